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

# The same with an integer divide by 3, which leaves no leading quotient
# bits for the early out to skip
.macro INT_DIVIDE
  csrr t2, vl
  vsetvli t0, zero, e32, m8, ta, ma
  li t1, 3
  vdivu.vx v8, v16, t1
.endm

PV_PROLOGUE 0x9b05688c2b3e6c1f

  csrr s11, vlenb
  addi s11, s11, -64

  # SOURCES
  vsetvli t0, zero, e32, m8, ta, ma
  li s0, DATA_BASE
  vle32.v v16, (s0)
  li s0, DATA_BASE + 0x1000
  vle32.v v24, (s0)
  csrr t2, vl

  # Every load below reads its own page. A bad beat at offset 0x40 of that
  # page traps or trims at the same element on both builds. The add behind
  # each load reads its destination again after the handler has skipped it.

  # UNIT-STRIDE
  # Element 16
  FP_DIVIDE
  li a1, 32
  vsetvli a2, a1, e32, m4, ta, ma
  li s2, DATA_BASE + 0x2000
  vle32.v v12, (s2)
  vadd.vv v4, v12, v12

  # MASKED UNIT-STRIDE
  # Even elements active, element 16
  li t1, 0x55555555
  vsetvli t0, zero, e32, m1, ta, ma
  vmv.v.x v0, t1
  FP_DIVIDE
  li a1, 32
  vsetvli a2, a1, e32, m4, ta, ma
  li s2, DATA_BASE + 0x3000
  vle32.v v12, (s2), v0.t
  vadd.vv v4, v12, v12

  # STRIDED
  # Stride 8, element 8
  INT_DIVIDE
  li a1, 32
  vsetvli a2, a1, e32, m4, ta, ma
  li s2, DATA_BASE + 0x4000
  li t1, 8
  vlse32.v v12, (s2), t1
  vadd.vv v4, v12, v12

  # UNORDERED INDEXED
  # Offsets 8i, element 8
  FP_DIVIDE
  li a1, 32
  vsetvli a2, a1, e32, m4, ta, ma
  vid.v v4
  vsll.vi v4, v4, 3
  li s2, DATA_BASE + 0x5000
  vluxei32.v v12, (s2), v4
  vadd.vv v4, v12, v12

  # ORDERED INDEXED
  # Offsets 8i, element 8
  INT_DIVIDE
  li a1, 32
  vsetvli a2, a1, e32, m4, ta, ma
  vid.v v4
  vsll.vi v4, v4, 3
  li s2, DATA_BASE + 0x6000
  vloxei32.v v12, (s2), v4
  vadd.vv v4, v12, v12

  # UNIT-STRIDE SEGMENT
  # Fields in v10, v12 and v14, field 1 of segment 5, so field 0 of
  # segment 5 is written as well
  FP_DIVIDE
  li a1, 16
  vsetvli a2, a1, e32, m2, ta, ma
  li s2, DATA_BASE + 0x7000
  vlseg3e32.v v10, (s2)
  vadd.vv v2, v10, v14

  # STRIDED SEGMENT
  # Stride 16, field 0 of segment 4
  FP_DIVIDE
  li a1, 16
  vsetvli a2, a1, e32, m2, ta, ma
  li s2, DATA_BASE + 0x8000
  li t1, 16
  vlsseg3e32.v v10, (s2), t1
  vadd.vv v2, v10, v14

  # UNORDERED INDEXED SEGMENT
  # Offsets 16i, field 0 of segment 4
  FP_DIVIDE
  li a1, 16
  vsetvli a2, a1, e32, m2, ta, ma
  vid.v v2
  vsll.vi v2, v2, 4
  li s2, DATA_BASE + 0x9000
  vluxseg3ei32.v v10, (s2), v2
  vadd.vv v2, v10, v14

  # ORDERED INDEXED SEGMENT
  # Offsets 16i, field 0 of segment 4
  INT_DIVIDE
  li a1, 16
  vsetvli a2, a1, e32, m2, ta, ma
  vid.v v2
  vsll.vi v2, v2, 4
  li s2, DATA_BASE + 0xa000
  vloxseg3ei32.v v10, (s2), v2
  vadd.vv v2, v10, v14

  # WHOLE REGISTER
  # Element 16
  FP_DIVIDE
  li s2, DATA_BASE + 0xb000
  vl4re32.v v12, (s2)
  li a1, 32
  vsetvli a2, a1, e32, m4, ta, ma
  vadd.vv v4, v12, v12

  # FAULT-ONLY-FIRST
  # LMUL 8 from v8 on. A bad beat at offset 0 traps at element 0, one at
  # offset 0x40 trims vl to 16. The vsetvli that keeps vl waits for the
  # final vl.
  FP_DIVIDE
  li a1, 64
  vsetvli a2, a1, e32, m8, ta, ma
  li s2, DATA_BASE + 0xc000
  vle32ff.v v8, (s2)
  vsetvli zero, zero, e32, m8, ta, ma
  vadd.vv v0, v8, v8

  # FAULT-ONLY-FIRST SEGMENT
  # Four fields from v8 on. Offset 0 traps in segment 0, offset 0x40 trims
  # vl to 4.
  FP_DIVIDE
  li a1, 16
  vsetvli a2, a1, e32, m2, ta, ma
  li s2, DATA_BASE + 0xd000
  vlseg4e32ff.v v8, (s2)
  vsetvli zero, zero, e32, m2, ta, ma
  vadd.vv v2, v10, v14

  # 64-BIT ELEMENTS
  # PV-A only, behind an FP64 divide: unit-stride and ordered indexed at
  # element 8
  bnez s11, 1f
  csrr t2, vl
  vsetvli t0, zero, e64, m8, ta, ma
  vfdiv.vv v8, v16, v24
  li a1, 32
  vsetvli a2, a1, e64, m4, ta, ma
  li s2, DATA_BASE + 0xe000
  vle64.v v12, (s2)
  vadd.vv v4, v12, v12

  csrr t2, vl
  vsetvli t0, zero, e64, m8, ta, ma
  vfdiv.vv v8, v16, v24
  li a1, 32
  vsetvli a2, a1, e64, m4, ta, ma
  vid.v v4
  vsll.vi v4, v4, 3
  li s2, DATA_BASE + 0xf000
  vloxei64.v v12, (s2), v4
  vadd.vv v4, v12, v12
1:
  PV_PASS

PV_EPILOGUE
