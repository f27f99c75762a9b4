.include "pv_env.inc"

# An LMUL 8 divide into v8 to v15 commits at once and leaves most of the
# window free, so the load behind it takes its slot before its reads return.
# Each load writes into v8 to v15, so its write-back waits for the divide
# (WAW). The CSR read in front waits for every earlier vector instruction,
# so each case starts on idle units.
.macro FP_DIVIDE
  csrr t2, vl
  vsetvli t0, zero, e32, m8, ta, ma
  vfdiv.vv v8, v16, v24
.endm

# Divide by 3, which leaves the early out no leading quotient bits to skip
.macro INT_DIVIDE
  csrr t2, vl
  vsetvli t0, zero, e32, m8, ta, ma
  li t1, 3
  vdivu.vx v8, v16, t1
.endm

.macro FP64_DIVIDE
  csrr t2, vl
  vsetvli t0, zero, e64, m8, ta, ma
  vfdiv.vv v8, v16, v24
.endm

# Odd elements active, so on PV-A an inactive element shares the bad beat
# with the faulting one
.macro ODD_MASK
  li t1, 0xaaaaaaaa
  vsetvli t0, zero, e32, m1, ta, ma
  vmv.v.x v0, t1
.endm

PV_PROLOGUE 0x3c6ef372fe94f82b

  csrr s11, vlenb
  addi s11, s11, -64

  # SOURCES
  vsetvli t0, zero, e32, m8, ta, ma
  li s0, DATA_BASE
  vle32.v v16, (s0)
  li s0, DATA_BASE + 0x1000
  vle32.v v24, (s0)
  csrr t2, vl

  # Every load below reads its own page. Apart from the mask load, the bad
  # beat at the offset that its case names traps or trims at the same
  # element on both builds. The add behind each load reads its destination
  # again after the handler has skipped it.

  # MASK LOAD
  # Element 32 at offset 0x20 on PV-A, element 16 at offset 0x10 on PV-E
  FP_DIVIDE
  vsetvli a2, zero, e8, m8, ta, ma
  li s2, DATA_BASE + 0x2000
  vlm.v v12, (s2)
  vsetvli a2, zero, e8, m1, ta, ma
  vadd.vv v4, v12, v12

  # MASKED STRIDED
  # Stride 8, element 17 at offset 0x88
  ODD_MASK
  INT_DIVIDE
  li a1, 32
  vsetvli a2, a1, e32, m4, ta, ma
  li s2, DATA_BASE + 0x3000
  li t1, 8
  vlse32.v v12, (s2), t1, v0.t
  vadd.vv v4, v12, v12

  # MASKED UNORDERED INDEXED
  # Offsets 8i, element 17 at offset 0x88
  ODD_MASK
  FP_DIVIDE
  li a1, 32
  vsetvli a2, a1, e32, m4, ta, ma
  vid.v v4
  vsll.vi v4, v4, 3
  li s2, DATA_BASE + 0x4000
  vluxei32.v v12, (s2), v4, v0.t
  vadd.vv v4, v12, v12

  # MASKED ORDERED INDEXED
  # Offsets 8i, element 17 at offset 0x88
  ODD_MASK
  INT_DIVIDE
  li a1, 32
  vsetvli a2, a1, e32, m4, ta, ma
  vid.v v4
  vsll.vi v4, v4, 3
  li s2, DATA_BASE + 0x5000
  vloxei32.v v12, (s2), v4, v0.t
  vadd.vv v4, v12, v12

  # MASKED SEGMENT
  # Three fields from v10, field 0 of segment 9 at offset 0x6c
  ODD_MASK
  FP_DIVIDE
  li a1, 16
  vsetvli a2, a1, e32, m2, ta, ma
  li s2, DATA_BASE + 0x6000
  vlseg3e32.v v10, (s2), v0.t
  vadd.vv v2, v10, v14

  # 64-BIT ELEMENTS
  # PV-A only, behind an FP64 divide
  bnez s11, 1f

  # Strided, stride 16, element 16 at offset 0x100
  FP64_DIVIDE
  li a1, 32
  vsetvli a2, a1, e64, m4, ta, ma
  li s2, DATA_BASE + 0x7000
  li t1, 16
  vlse64.v v12, (s2), t1
  vadd.vv v4, v12, v12

  # Segment, three fields from v10, field 2 of segment 6 at offset 0xa0
  FP64_DIVIDE
  li a1, 16
  vsetvli a2, a1, e64, m2, ta, ma
  li s2, DATA_BASE + 0x8000
  vlseg3e64.v v10, (s2)
  vadd.vv v2, v10, v14

  # Whole register, element 16 at offset 0x80
  FP64_DIVIDE
  li s2, DATA_BASE + 0x9000
  vl4re64.v v12, (s2)
  li a1, 32
  vsetvli a2, a1, e64, m4, ta, ma
  vadd.vv v4, v12, v12

  # Fault-only-first, LMUL 8 from v8. Offset 0 traps at element 0, offset
  # 0x100 trims vl to 32. The vsetvli that keeps vl waits for the final vl.
  FP64_DIVIDE
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  li s2, DATA_BASE + 0xa000
  vle64ff.v v8, (s2)
  vsetvli zero, zero, e64, m8, ta, ma
  vadd.vv v0, v8, v8
1:
  PV_PASS

PV_EPILOGUE
