// Build parameters, shared types and instruction encodings of the vector unit.
package pv_pkg;

  // BUILD SELECTION
  // PV_BUILD_E selects PV-E, PV_BUILD_F the small formal build, neither PV-A.
`ifdef PV_BUILD_E
  localparam int VLEN = 256;
  localparam int LANES = 2;
  localparam int ELEN = 32;
  localparam bit HAS_FP64 = 1'b0;
  localparam bit HAS_XLATE = 1'b0;
  localparam int MEM_DW = 64;
`elsif PV_BUILD_F
  localparam int VLEN = 128;
  localparam int LANES = 2;
  localparam int ELEN = 32;
  localparam bit HAS_FP64 = 1'b0;
  localparam bit HAS_XLATE = 1'b1;
  localparam int MEM_DW = 64;
`else
  localparam int VLEN = 512;
  localparam int LANES = 4;
  localparam int ELEN = 64;
  localparam bit HAS_FP64 = 1'b1;
  localparam bit HAS_XLATE = 1'b1;
  localparam int MEM_DW = 256;
`endif

  // DERIVED SIZES
  localparam int XLEN = 64;
  localparam int LANE_W = ELEN;  // bits per lane word
  localparam int DLEN = LANES * LANE_W;  // bits per element group
  localparam int DLEN_B = DLEN / 8;
  localparam int GROUPS_PER_REG = VLEN / DLEN;
  localparam int NUM_GROUPS = 32 * GROUPS_PER_REG;
  localparam int GRP_W = $clog2(NUM_GROUPS);
  localparam int BANKS = 2;  // banks per lane slice
  localparam int BANK_ROWS = NUM_GROUPS / BANKS;  // words per bank
  localparam int ROW_W = $clog2(BANK_ROWS);
  localparam int RD_PORTS = 3;  // read ports per bank
  localparam int RD_LAT = 2;  // grant to operand data
  localparam int MASK_W = DLEN / 8;  // mask bits per operand response
  localparam int VLMAX_MAX = 8 * VLEN / 8;  // LMUL 8 at SEW 8
  localparam int VL_W = $clog2(VLMAX_MAX + 1);
  localparam int ELEM_W = $clog2(VLMAX_MAX);
  localparam int MEM_DB = MEM_DW / 8;
  localparam int MEM_BEAT_OFS_W = $clog2(MEM_DB);

  // SECDED CODEWORDS
  // A word is data plus one poison bit, covered by SECDED check bits.
  localparam int ECC_CHECK_W = (LANE_W == 64) ? 8 : 7;
  localparam int CW_W = LANE_W + 1 + ECC_CHECK_W;  // 73 or 40

  // WINDOW AND TAGS
  localparam int TAG_W = 5;
  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int IQ_DEPTH = 4;
  localparam int IQ_PTR_W = $clog2(IQ_DEPTH);
  localparam int IQ_CNT_W = $clog2(IQ_DEPTH + 1);
  localparam int UNDO_DEPTH = 8;
  localparam int NUM_FU = 6;

  // DISPATCH QUEUE AND MEMORY IDS
  // A memory id is a window pointer with its wrap bit. Instructions in the
  // window and the dispatch queue hold consecutive ids, so the low bits are
  // the window slot an instruction has or will get.
  localparam int DQ_DEPTH = SLOTS;
  localparam int MID_W = SLOT_W + 1;
  localparam int MIDS = 2 * SLOTS;
  localparam int LDBUF_BEATS = 64;  // load data buffer

  // ADDRESSES
  localparam int VA_W = 64;
  localparam int PA_W = 56;
  localparam int PAGE_OFS_W = 12;
  localparam int VPN_W = VA_W - PAGE_OFS_W;
  localparam int PPN_W = PA_W - PAGE_OFS_W;

  // AXI
  localparam int AXI_ID_W = 4;
  localparam int AXI_MAX_BURSTS = 16;
  localparam int AXI_MAX_BEATS = 4;

  // FUNCTIONAL UNITS
  typedef enum logic [2:0] {
    FU_ALU  = 3'd0,
    FU_MUL  = 3'd1,
    FU_FPU  = 3'd2,
    FU_PERM = 3'd3,
    FU_LD   = 3'd4,
    FU_ST   = 3'd5,
    FU_NONE = 3'd7
  } fu_e;

  // Units present in this build; instructions for an absent unit decode as illegal.
  localparam logic [NUM_FU-1:0] FU_PRESENT = 6'b111111;

  // FP reductions in the permute unit; without them they decode as illegal.
  localparam bit PERM_FP_REDUCE = 1'b1;

  // FPU lane blocks present in this build; their instructions decode as illegal otherwise.
  localparam int FP_BLOCK_CVT = 0;
  localparam int FP_BLOCK_DIVSQRT = 1;
  localparam int FP_BLOCK_REC7 = 2;
  localparam logic [2:0] FP_BLOCKS_PRESENT = 3'b111;

  // Memory access forms the address pipeline handles; the others decode as illegal.
  localparam int MEM_FORM_INDEXED = 0;
  localparam int MEM_FORM_SEGMENT = 1;
  localparam int MEM_FORM_FF = 2;
  localparam int MEM_FORM_MASK = 3;
  localparam logic [3:0] MEM_FORMS_PRESENT = 4'b1111;

  // MAJOR OPCODES
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_OP_V = 7'b1010111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // OP-V FUNCT3 CATEGORIES
  typedef enum logic [2:0] {
    OPIVV = 3'b000,
    OPFVV = 3'b001,
    OPMVV = 3'b010,
    OPIVI = 3'b011,
    OPIVX = 3'b100,
    OPFVF = 3'b101,
    OPMVX = 3'b110,
    OPCFG = 3'b111
  } opcat_e;

  // OPI FUNCT6
  localparam logic [5:0] F6_VADD = 6'b000000;
  localparam logic [5:0] F6_VSUB = 6'b000010;
  localparam logic [5:0] F6_VRSUB = 6'b000011;
  localparam logic [5:0] F6_VMINU = 6'b000100;
  localparam logic [5:0] F6_VMIN = 6'b000101;
  localparam logic [5:0] F6_VMAXU = 6'b000110;
  localparam logic [5:0] F6_VMAX = 6'b000111;
  localparam logic [5:0] F6_VAND = 6'b001001;
  localparam logic [5:0] F6_VOR = 6'b001010;
  localparam logic [5:0] F6_VXOR = 6'b001011;
  localparam logic [5:0] F6_VRGATHER = 6'b001100;
  localparam logic [5:0] F6_VSLIDEUP = 6'b001110;  // vrgatherei16 under OPIVV
  localparam logic [5:0] F6_VSLIDEDOWN = 6'b001111;
  localparam logic [5:0] F6_VADC = 6'b010000;
  localparam logic [5:0] F6_VMADC = 6'b010001;
  localparam logic [5:0] F6_VSBC = 6'b010010;
  localparam logic [5:0] F6_VMSBC = 6'b010011;
  localparam logic [5:0] F6_VMERGE = 6'b010111;  // vmv.v.* when vm is set
  localparam logic [5:0] F6_VMSEQ = 6'b011000;
  localparam logic [5:0] F6_VMSNE = 6'b011001;
  localparam logic [5:0] F6_VMSLTU = 6'b011010;
  localparam logic [5:0] F6_VMSLT = 6'b011011;
  localparam logic [5:0] F6_VMSLEU = 6'b011100;
  localparam logic [5:0] F6_VMSLE = 6'b011101;
  localparam logic [5:0] F6_VMSGTU = 6'b011110;
  localparam logic [5:0] F6_VMSGT = 6'b011111;
  localparam logic [5:0] F6_VSADDU = 6'b100000;
  localparam logic [5:0] F6_VSADD = 6'b100001;
  localparam logic [5:0] F6_VSSUBU = 6'b100010;
  localparam logic [5:0] F6_VSSUB = 6'b100011;
  localparam logic [5:0] F6_VSLL = 6'b100101;
  localparam logic [5:0] F6_VSMUL = 6'b100111;  // vmv<nr>r under OPIVI
  localparam logic [5:0] F6_VSRL = 6'b101000;
  localparam logic [5:0] F6_VSRA = 6'b101001;
  localparam logic [5:0] F6_VSSRL = 6'b101010;
  localparam logic [5:0] F6_VSSRA = 6'b101011;
  localparam logic [5:0] F6_VNSRL = 6'b101100;
  localparam logic [5:0] F6_VNSRA = 6'b101101;
  localparam logic [5:0] F6_VNCLIPU = 6'b101110;
  localparam logic [5:0] F6_VNCLIP = 6'b101111;
  localparam logic [5:0] F6_VWREDSUMU = 6'b110000;
  localparam logic [5:0] F6_VWREDSUM = 6'b110001;

  // OPM FUNCT6
  localparam logic [5:0] F6_VREDSUM = 6'b000000;
  localparam logic [5:0] F6_VREDAND = 6'b000001;
  localparam logic [5:0] F6_VREDOR = 6'b000010;
  localparam logic [5:0] F6_VREDXOR = 6'b000011;
  localparam logic [5:0] F6_VREDMINU = 6'b000100;
  localparam logic [5:0] F6_VREDMIN = 6'b000101;
  localparam logic [5:0] F6_VREDMAXU = 6'b000110;
  localparam logic [5:0] F6_VREDMAX = 6'b000111;
  localparam logic [5:0] F6_VAADDU = 6'b001000;
  localparam logic [5:0] F6_VAADD = 6'b001001;
  localparam logic [5:0] F6_VASUBU = 6'b001010;
  localparam logic [5:0] F6_VASUB = 6'b001011;
  localparam logic [5:0] F6_VSLIDE1UP = 6'b001110;
  localparam logic [5:0] F6_VSLIDE1DN = 6'b001111;
  localparam logic [5:0] F6_VWXUNARY0  = 6'b010000;  // vmv.x.s, vcpop.m, vfirst.m; vmv.s.x under OPMVX
  localparam logic [5:0] F6_VXUNARY0 = 6'b010010;  // vzext, vsext
  localparam logic [5:0] F6_VMUNARY0 = 6'b010100;  // vmsbf, vmsof, vmsif, viota, vid
  localparam logic [5:0] F6_VCOMPRESS = 6'b010111;
  localparam logic [5:0] F6_VMANDN = 6'b011000;
  localparam logic [5:0] F6_VMAND = 6'b011001;
  localparam logic [5:0] F6_VMOR = 6'b011010;
  localparam logic [5:0] F6_VMXOR = 6'b011011;
  localparam logic [5:0] F6_VMORN = 6'b011100;
  localparam logic [5:0] F6_VMNAND = 6'b011101;
  localparam logic [5:0] F6_VMNOR = 6'b011110;
  localparam logic [5:0] F6_VMXNOR = 6'b011111;
  localparam logic [5:0] F6_VDIVU = 6'b100000;
  localparam logic [5:0] F6_VDIV = 6'b100001;
  localparam logic [5:0] F6_VREMU = 6'b100010;
  localparam logic [5:0] F6_VREM = 6'b100011;
  localparam logic [5:0] F6_VMULHU = 6'b100100;
  localparam logic [5:0] F6_VMUL = 6'b100101;
  localparam logic [5:0] F6_VMULHSU = 6'b100110;
  localparam logic [5:0] F6_VMULH = 6'b100111;
  localparam logic [5:0] F6_VMADD = 6'b101001;
  localparam logic [5:0] F6_VNMSUB = 6'b101011;
  localparam logic [5:0] F6_VMACC = 6'b101101;
  localparam logic [5:0] F6_VNMSAC = 6'b101111;
  localparam logic [5:0] F6_VWADDU = 6'b110000;
  localparam logic [5:0] F6_VWADD = 6'b110001;
  localparam logic [5:0] F6_VWSUBU = 6'b110010;
  localparam logic [5:0] F6_VWSUB = 6'b110011;
  localparam logic [5:0] F6_VWADDU_W = 6'b110100;
  localparam logic [5:0] F6_VWADD_W = 6'b110101;
  localparam logic [5:0] F6_VWSUBU_W = 6'b110110;
  localparam logic [5:0] F6_VWSUB_W = 6'b110111;
  localparam logic [5:0] F6_VWMULU = 6'b111000;
  localparam logic [5:0] F6_VWMULSU = 6'b111010;
  localparam logic [5:0] F6_VWMUL = 6'b111011;
  localparam logic [5:0] F6_VWMACCU = 6'b111100;
  localparam logic [5:0] F6_VWMACC = 6'b111101;
  localparam logic [5:0] F6_VWMACCUS = 6'b111110;
  localparam logic [5:0] F6_VWMACCSU = 6'b111111;

  // OPF FUNCT6
  localparam logic [5:0] F6_VFADD = 6'b000000;
  localparam logic [5:0] F6_VFREDUSUM = 6'b000001;
  localparam logic [5:0] F6_VFSUB = 6'b000010;
  localparam logic [5:0] F6_VFREDOSUM = 6'b000011;
  localparam logic [5:0] F6_VFMIN = 6'b000100;
  localparam logic [5:0] F6_VFREDMIN = 6'b000101;
  localparam logic [5:0] F6_VFMAX = 6'b000110;
  localparam logic [5:0] F6_VFREDMAX = 6'b000111;
  localparam logic [5:0] F6_VFSGNJ = 6'b001000;
  localparam logic [5:0] F6_VFSGNJN = 6'b001001;
  localparam logic [5:0] F6_VFSGNJX = 6'b001010;
  localparam logic [5:0] F6_VFSLIDE1UP = 6'b001110;
  localparam logic [5:0] F6_VFSLIDE1DN = 6'b001111;
  localparam logic [5:0] F6_VWFUNARY0 = 6'b010000;  // vfmv.f.s; vfmv.s.f under OPFVF
  localparam logic [5:0] F6_VFUNARY0 = 6'b010010;  // conversions
  localparam logic [5:0] F6_VFUNARY1 = 6'b010011;  // vfsqrt, vfrsqrt7, vfrec7, vfclass
  localparam logic [5:0] F6_VFMERGE = 6'b010111;  // vfmv.v.f when vm is set
  localparam logic [5:0] F6_VMFEQ = 6'b011000;
  localparam logic [5:0] F6_VMFLE = 6'b011001;
  localparam logic [5:0] F6_VMFLT = 6'b011011;
  localparam logic [5:0] F6_VMFNE = 6'b011100;
  localparam logic [5:0] F6_VMFGT = 6'b011101;
  localparam logic [5:0] F6_VMFGE = 6'b011111;
  localparam logic [5:0] F6_VFDIV = 6'b100000;
  localparam logic [5:0] F6_VFRDIV = 6'b100001;
  localparam logic [5:0] F6_VFMUL = 6'b100100;
  localparam logic [5:0] F6_VFRSUB = 6'b100111;
  localparam logic [5:0] F6_VFMADD = 6'b101000;
  localparam logic [5:0] F6_VFNMADD = 6'b101001;
  localparam logic [5:0] F6_VFMSUB = 6'b101010;
  localparam logic [5:0] F6_VFNMSUB = 6'b101011;
  localparam logic [5:0] F6_VFMACC = 6'b101100;
  localparam logic [5:0] F6_VFNMACC = 6'b101101;
  localparam logic [5:0] F6_VFMSAC = 6'b101110;
  localparam logic [5:0] F6_VFNMSAC = 6'b101111;
  localparam logic [5:0] F6_VFWADD = 6'b110000;
  localparam logic [5:0] F6_VFWREDUSUM = 6'b110001;
  localparam logic [5:0] F6_VFWSUB = 6'b110010;
  localparam logic [5:0] F6_VFWREDOSUM = 6'b110011;
  localparam logic [5:0] F6_VFWADD_W = 6'b110100;
  localparam logic [5:0] F6_VFWSUB_W = 6'b110110;
  localparam logic [5:0] F6_VFWMUL = 6'b111000;
  localparam logic [5:0] F6_VFWMACC = 6'b111100;
  localparam logic [5:0] F6_VFWNMACC = 6'b111101;
  localparam logic [5:0] F6_VFWMSAC = 6'b111110;
  localparam logic [5:0] F6_VFWNMSAC = 6'b111111;

  // MEMORY ENCODING FIELDS
  typedef enum logic [1:0] {
    MOP_UNIT     = 2'b00,
    MOP_INDEX_UO = 2'b01,
    MOP_STRIDE   = 2'b10,
    MOP_INDEX_O  = 2'b11
  } mop_e;

  localparam logic [4:0] LUMOP_UNIT = 5'b00000;
  localparam logic [4:0] LUMOP_WHOLE = 5'b01000;
  localparam logic [4:0] LUMOP_MASK = 5'b01011;
  localparam logic [4:0] LUMOP_FF = 5'b10000;

  // Element width as coded in the width field of vector loads and stores
  localparam logic [2:0] VWIDTH_8 = 3'b000;
  localparam logic [2:0] VWIDTH_16 = 3'b101;
  localparam logic [2:0] VWIDTH_32 = 3'b110;
  localparam logic [2:0] VWIDTH_64 = 3'b111;

  // VTYPE
  typedef enum logic [2:0] {
    SEW_8  = 3'd0,
    SEW_16 = 3'd1,
    SEW_32 = 3'd2,
    SEW_64 = 3'd3
  } sew_e;

  typedef struct packed {
    logic       vill;
    logic       vma;
    logic       vta;
    logic [2:0] vsew;   // sew_e coding, 3'd4 and up reserved
    logic [2:0] vlmul;  // 100 reserved, 101 1/8, 110 1/4, 111 1/2, 000 to 011 1 to 8
  } vtype_t;

  // CSR ADDRESSES
  localparam logic [11:0] CSR_VSTART = 12'h008;
  localparam logic [11:0] CSR_VXSAT = 12'h009;
  localparam logic [11:0] CSR_VXRM = 12'h00A;
  localparam logic [11:0] CSR_VCSR = 12'h00F;
  localparam logic [11:0] CSR_VL = 12'hC20;
  localparam logic [11:0] CSR_VTYPE = 12'hC21;
  localparam logic [11:0] CSR_VLENB = 12'hC22;
  localparam logic [11:0] CSR_ERRINFO = 12'h8C0;  // head record of the error log
  localparam logic [11:0] CSR_ERRADDR = 12'h8C1;  // address of the head record
  localparam logic [11:0] CSR_ERRPOP = 12'h8C2;  // a write pops the head record
  localparam logic [11:0] CSR_ERROVF = 12'h8C3;  // records lost to a full log
  localparam logic [11:0] CSR_SCRUB = 12'h8C4;  // scrubber control
  localparam logic [11:0] CSR_RGN0 = 12'h8D0;  // first PV-E range region register

  // TRAP CAUSES
  localparam logic [5:0] CAUSE_ILLEGAL = 6'd2;
  localparam logic [5:0] CAUSE_LD_ACCESS = 6'd5;
  localparam logic [5:0] CAUSE_ST_ACCESS = 6'd7;
  localparam logic [5:0] CAUSE_LD_PAGE = 6'd13;
  localparam logic [5:0] CAUSE_ST_PAGE = 6'd15;
  localparam logic [5:0] CAUSE_HW_ERROR = 6'd19;

  // RESPONSE PORT
  typedef enum logic [1:0] {
    RSP_EARLY  = 2'd0,
    RSP_RETIRE = 2'd1,
    RSP_FLAGS  = 2'd2
  } rsp_kind_e;

  typedef enum logic [1:0] {
    RET_DONE        = 2'd0,
    RET_TRAP        = 2'd1,
    RET_INTERRUPTED = 2'd2
  } ret_status_e;

  // MMU PORT
  typedef enum logic [1:0] {
    MMU_OK           = 2'd0,
    MMU_PAGE_FAULT   = 2'd1,
    MMU_ACCESS_FAULT = 2'd2
  } mmu_fault_e;

  typedef enum logic [1:0] {
    PAGE_4K = 2'd0,
    PAGE_2M = 2'd1,
    PAGE_1G = 2'd2
  } page_size_e;

  typedef enum logic [1:0] {
    SFENCE_ALL  = 2'd0,
    SFENCE_ASID = 2'd1,
    SFENCE_PAGE = 2'd2
  } sfence_kind_e;

  // DISPATCHED INSTRUCTION
  // Register operand range: first register and number of registers (1 to 8).
  typedef struct packed {
    logic       en;
    logic [4:0] base;
    logic [3:0] nregs;
  } vreg_range_t;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [SLOT_W-1:0] slot;
    logic              no_slot;     // vsetvl family, CSR access, dispatch-time interrupt
    logic [31:0]       insn;
    fu_e               fu;
    logic              illegal;     // traps with cause 2 at the commit point
    logic              irq_stop;    // stopped before it started by a pending interrupt
    // raw fields
    logic [5:0]        funct6;
    opcat_e            funct3;
    logic              vm;
    logic [4:0]        vd;
    logic [4:0]        vs1;
    logic [4:0]        vs2;
    // scalar operands
    logic [XLEN-1:0]   rs1_val;
    logic [XLEN-1:0]   rs2_val;
    logic [2:0]        frm;
    // bound vector state
    vtype_t            vtype;
    logic [VL_W-1:0]   vl;
    logic [ELEM_W-1:0] vstart;
    logic [1:0]        vxrm;
    // memory fields
    logic              is_load;
    logic              is_store;
    mop_e              mop;
    logic [4:0]        umop;        // lumop or sumop
    logic [2:0]        nf;
    logic [2:0]        eew;         // sew_e coding of the memory element width
    // register ranges for the scoreboard
    vreg_range_t       rd_vd;       // destination, written
    vreg_range_t       rs_vd;       // old destination or store data, read
    vreg_range_t       rs_vs1;
    vreg_range_t       rs_vs2;
    logic              rs_v0;       // v0 read as mask or carry
    // width class of the operation
    logic              wide_vd;     // destination EEW is 2 x SEW
    logic              wide_vs2;    // vs2 EEW is 2 x SEW
    logic              mask_vd;     // destination is a mask register
    // commit class
    logic              scalar_ret;  // returns a scalar, commits after its sources are decoded
    logic              is_fp;       // delivers fflags
    logic [XLEN-1:0]   result;      // scalar result of a slotless instruction
  } uop_t;

  // COMPLETION AND FAULTS
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              has_scalar;
    logic [XLEN-1:0]   scalar;
    logic [4:0]        fflags;
    logic              vxsat;
    logic              trap;        // precise trap of this instruction
    logic              stopped;     // stopped by an interrupt request
    logic              trim;        // fault-only-first load trimmed vl to vstart
    logic [5:0]        cause;
    logic [XLEN-1:0]   tval;
    logic [VL_W-1:0]   vstart;      // trap or stop point, or new vl for a trim
  } cpl_t;

  // ERROR LOG RECORDS
  typedef enum logic [2:0] {
    ERR_ECC_CORR   = 3'd0,
    ERR_ECC_UNCORR = 3'd1,
    ERR_POISON_ST  = 3'd2,
    ERR_BUS_WRITE  = 3'd3,
    ERR_SCRUB_CORR = 3'd4,
    ERR_SCRUB_UNC  = 3'd5
  } err_kind_e;

  typedef struct packed {
    err_kind_e        kind;
    logic [4:0]       vreg;
    logic [3:0]       word;      // word of the register in its lane
    logic [1:0]       lane;
    logic [1:0]       copy;      // physical copy (read port) or 3 for the mask copy
    logic [7:0]       syndrome;
    logic [TAG_W-1:0] tag;
    logic [XLEN-1:0]  addr;
    logic             irq;       // needs service, raises the error interrupt
  } err_rec_t;

  // HELPERS
  function automatic int unsigned sew_bits(input logic [2:0] sew);
    return 32'd8 << sew;
  endfunction

  // Slot age relative to the oldest slot of the window
  function automatic logic [SLOT_W-1:0] slot_age(input logic [SLOT_W-1:0] slot,
                                                 input logic [SLOT_W-1:0] head);
    return slot - head;
  endfunction

  // Memory id of a window slot. The age must wrap at SLOT_W bits: inside the
  // MID_W cast the subtraction would be done at MID_W bits and land SLOTS off.
  function automatic logic [MID_W-1:0] slot_mid(input logic [SLOT_W-1:0] slot,
                                                input logic [MID_W-1:0] head);
    return head + MID_W'(slot_age(slot, head[SLOT_W-1:0]));
  endfunction

  // Ids that hold a window slot
  function automatic logic [MIDS-1:0] mid_window(input logic [MID_W-1:0] head,
                                                 input logic [MID_W-1:0] tail);
    logic [MIDS-1:0] live;
    for (int m = 0; m < MIDS; m++) begin
      live[m] = MID_W'(MID_W'(m) - head) < MID_W'(tail - head);
    end
    return live;
  endfunction

  // Ids removed by a squash: the squashed slots and the whole dispatch queue
  function automatic logic [MIDS-1:0] mid_squash(
      input logic squash_valid, input logic [SLOTS-1:0] squash_mask, input logic [MID_W-1:0] head,
      input logic [MID_W-1:0] tail);
    logic [MIDS-1:0] live;
    logic [MIDS-1:0] dead;
    live = mid_window(head, tail);
    for (int m = 0; m < MIDS; m++) begin
      dead[m] = squash_valid && (!live[m] || squash_mask[m%SLOTS]);
    end
    return dead;
  endfunction

endpackage
