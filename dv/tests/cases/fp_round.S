.include "pv_env.inc"
PV_PROLOGUE 0x6a09e667f3bcc909

# Runs every operation under one rounding mode and records the flags of
# each. A multiply-add destination is first set from the addend row, because
# those forms overwrite it.
.macro ROUND_MODE mode, table, out, width
  csrwi frm, \mode
  li t3, \out
  la a5, \table
  vle\width\().v v1, (a5)
  addi a5, a5, 128
  vle\width\().v v2, (a5)
  addi a5, a5, 128
  vle\width\().v v3, (a5)
  csrwi fflags, 0
  vfadd.vv v8, v1, v2
  csrr t1, fflags
  sd t1, 0(t3)
  csrwi fflags, 0
  vfsub.vv v9, v1, v2
  csrr t1, fflags
  sd t1, 8(t3)
  csrwi fflags, 0
  vfmul.vv v10, v1, v2
  csrr t1, fflags
  sd t1, 16(t3)
  csrwi fflags, 0
  vfdiv.vv v11, v1, v2
  csrr t1, fflags
  sd t1, 24(t3)
  csrwi fflags, 0
  vfsqrt.v v12, v1
  csrr t1, fflags
  sd t1, 32(t3)
  vmv.v.v v13, v3
  csrwi fflags, 0
  vfmacc.vv v13, v1, v2
  csrr t1, fflags
  sd t1, 40(t3)
  vmv.v.v v14, v3
  csrwi fflags, 0
  vfnmsac.vv v14, v1, v2
  csrr t1, fflags
  sd t1, 48(t3)
  vmv.v.v v15, v3
  csrwi fflags, 0
  vfmsub.vv v15, v1, v2
  csrr t1, fflags
  sd t1, 56(t3)
  csrwi fflags, 0
  vfcvt.x.f.v v16, v1
  csrr t1, fflags
  sd t1, 64(t3)
  csrwi fflags, 0
  vfcvt.xu.f.v v17, v1
  csrr t1, fflags
  sd t1, 72(t3)
  csrwi fflags, 0
  vfcvt.f.x.v v18, v1
  csrr t1, fflags
  sd t1, 80(t3)
  csrwi fflags, 0
  vfcvt.f.xu.v v19, v1
  csrr t1, fflags
  sd t1, 88(t3)
  csrwi fflags, 0
  vfcvt.rtz.x.f.v v20, v2
  csrr t1, fflags
  sd t1, 96(t3)
  csrwi fflags, 0
  vfmin.vv v21, v1, v2
  csrr t1, fflags
  sd t1, 104(t3)
  csrwi fflags, 0
  vfmax.vv v22, v2, v3
  csrr t1, fflags
  sd t1, 112(t3)
  csrwi fflags, 0
  vmflt.vv v23, v1, v2
  csrr t1, fflags
  sd t1, 120(t3)
  csrwi fflags, 0
  vmfeq.vv v24, v1, v2
  csrr t1, fflags
  sd t1, 128(t3)
  csrwi fflags, 0
  vmfle.vv v25, v2, v3
  csrr t1, fflags
  sd t1, 136(t3)
  csrwi fflags, 0
  vfclass.v v26, v1
  csrr t1, fflags
  sd t1, 144(t3)
  csrwi fflags, 0
  vfrec7.v v27, v1
  csrr t1, fflags
  sd t1, 152(t3)
  csrwi fflags, 0
  vfrsqrt7.v v28, v1
  csrr t1, fflags
  sd t1, 160(t3)
  csrwi fflags, 0
  vfsgnjx.vv v29, v1, v2
  csrr t1, fflags
  sd t1, 168(t3)
  csrwi fflags, 0
  vfrdiv.vf v30, v1, ft0
  csrr t1, fflags
  sd t1, 176(t3)
  vmv.v.v v31, v3
  csrwi fflags, 0
  vfmadd.vf v31, ft0, v2
  csrr t1, fflags
  sd t1, 184(t3)
  addi t3, t3, 256
  vs8r.v v8, (t3)
  addi t3, t3, 512
  vs8r.v v16, (t3)
  addi t3, t3, 512
  vs8r.v v24, (t3)
.endm

  # FP32
  vsetivli a2, 16, e32, m1, tu, mu
  li t1, 0xffffffff3fc00001
  fmv.d.x ft0, t1
  ROUND_MODE 0, rows_32, DATA_BASE + 0x0, 32
  ROUND_MODE 1, rows_32, DATA_BASE + 0x2000, 32
  ROUND_MODE 2, rows_32, DATA_BASE + 0x4000, 32
  ROUND_MODE 3, rows_32, DATA_BASE + 0x6000, 32
  ROUND_MODE 4, rows_32, DATA_BASE + 0x8000, 32

  # FP64
  vsetivli a2, 8, e64, m1, tu, mu
  li t1, 0x3ff8000000000001
  fmv.d.x ft0, t1
  ROUND_MODE 0, rows_64, DATA_BASE + 0xa000, 64
  ROUND_MODE 1, rows_64, DATA_BASE + 0xc000, 64
  ROUND_MODE 2, rows_64, DATA_BASE + 0xe000, 64
  ROUND_MODE 3, rows_64, DATA_BASE + 0x10000, 64
  ROUND_MODE 4, rows_64, DATA_BASE + 0x12000, 64

  # WIDENING AND NARROWING
  li t3, DATA_BASE + 0x14000
  la a5, rows_32
  vsetivli a2, 16, e32, m1, tu, mu
  vle32.v v1, (a5)
  vle32.v v2, (a5)
  csrwi frm, 0
  csrwi fflags, 0
  vfwadd.vv v8, v1, v2
  csrr t1, fflags
  sd t1, 0(t3)
  csrwi fflags, 0
  vfwmul.vv v10, v1, v1
  csrr t1, fflags
  sd t1, 8(t3)
  csrwi fflags, 0
  vfwcvt.f.f.v v12, v1
  csrr t1, fflags
  sd t1, 16(t3)
  csrwi fflags, 0
  vfncvt.f.f.w v14, v8
  csrr t1, fflags
  sd t1, 24(t3)
  csrwi fflags, 0
  vfncvt.rod.f.f.w v15, v10
  csrr t1, fflags
  sd t1, 32(t3)
  csrwi fflags, 0
  vfncvt.x.f.w v16, v10
  csrr t1, fflags
  sd t1, 40(t3)
  csrwi fflags, 0
  vfncvt.f.x.w v17, v8
  csrr t1, fflags
  sd t1, 48(t3)
  csrwi fflags, 0
  vfwcvt.x.f.v v18, v1
  csrr t1, fflags
  sd t1, 56(t3)
  addi t3, t3, 64
  vs8r.v v8, (t3)
  addi t3, t3, 512
  vs8r.v v16, (t3)
  addi t3, t3, 512
  csrwi frm, 1
  csrwi fflags, 0
  vfwadd.vv v8, v1, v2
  csrr t1, fflags
  sd t1, 0(t3)
  csrwi fflags, 0
  vfwmul.vv v10, v1, v1
  csrr t1, fflags
  sd t1, 8(t3)
  csrwi fflags, 0
  vfwcvt.f.f.v v12, v1
  csrr t1, fflags
  sd t1, 16(t3)
  csrwi fflags, 0
  vfncvt.f.f.w v14, v8
  csrr t1, fflags
  sd t1, 24(t3)
  csrwi fflags, 0
  vfncvt.rod.f.f.w v15, v10
  csrr t1, fflags
  sd t1, 32(t3)
  csrwi fflags, 0
  vfncvt.x.f.w v16, v10
  csrr t1, fflags
  sd t1, 40(t3)
  csrwi fflags, 0
  vfncvt.f.x.w v17, v8
  csrr t1, fflags
  sd t1, 48(t3)
  csrwi fflags, 0
  vfwcvt.x.f.v v18, v1
  csrr t1, fflags
  sd t1, 56(t3)
  addi t3, t3, 64
  vs8r.v v8, (t3)
  addi t3, t3, 512
  vs8r.v v16, (t3)
  addi t3, t3, 512
  csrwi frm, 2
  csrwi fflags, 0
  vfwadd.vv v8, v1, v2
  csrr t1, fflags
  sd t1, 0(t3)
  csrwi fflags, 0
  vfwmul.vv v10, v1, v1
  csrr t1, fflags
  sd t1, 8(t3)
  csrwi fflags, 0
  vfwcvt.f.f.v v12, v1
  csrr t1, fflags
  sd t1, 16(t3)
  csrwi fflags, 0
  vfncvt.f.f.w v14, v8
  csrr t1, fflags
  sd t1, 24(t3)
  csrwi fflags, 0
  vfncvt.rod.f.f.w v15, v10
  csrr t1, fflags
  sd t1, 32(t3)
  csrwi fflags, 0
  vfncvt.x.f.w v16, v10
  csrr t1, fflags
  sd t1, 40(t3)
  csrwi fflags, 0
  vfncvt.f.x.w v17, v8
  csrr t1, fflags
  sd t1, 48(t3)
  csrwi fflags, 0
  vfwcvt.x.f.v v18, v1
  csrr t1, fflags
  sd t1, 56(t3)
  addi t3, t3, 64
  vs8r.v v8, (t3)
  addi t3, t3, 512
  vs8r.v v16, (t3)
  addi t3, t3, 512
  csrwi frm, 3
  csrwi fflags, 0
  vfwadd.vv v8, v1, v2
  csrr t1, fflags
  sd t1, 0(t3)
  csrwi fflags, 0
  vfwmul.vv v10, v1, v1
  csrr t1, fflags
  sd t1, 8(t3)
  csrwi fflags, 0
  vfwcvt.f.f.v v12, v1
  csrr t1, fflags
  sd t1, 16(t3)
  csrwi fflags, 0
  vfncvt.f.f.w v14, v8
  csrr t1, fflags
  sd t1, 24(t3)
  csrwi fflags, 0
  vfncvt.rod.f.f.w v15, v10
  csrr t1, fflags
  sd t1, 32(t3)
  csrwi fflags, 0
  vfncvt.x.f.w v16, v10
  csrr t1, fflags
  sd t1, 40(t3)
  csrwi fflags, 0
  vfncvt.f.x.w v17, v8
  csrr t1, fflags
  sd t1, 48(t3)
  csrwi fflags, 0
  vfwcvt.x.f.v v18, v1
  csrr t1, fflags
  sd t1, 56(t3)
  addi t3, t3, 64
  vs8r.v v8, (t3)
  addi t3, t3, 512
  vs8r.v v16, (t3)
  addi t3, t3, 512
  csrwi frm, 4
  csrwi fflags, 0
  vfwadd.vv v8, v1, v2
  csrr t1, fflags
  sd t1, 0(t3)
  csrwi fflags, 0
  vfwmul.vv v10, v1, v1
  csrr t1, fflags
  sd t1, 8(t3)
  csrwi fflags, 0
  vfwcvt.f.f.v v12, v1
  csrr t1, fflags
  sd t1, 16(t3)
  csrwi fflags, 0
  vfncvt.f.f.w v14, v8
  csrr t1, fflags
  sd t1, 24(t3)
  csrwi fflags, 0
  vfncvt.rod.f.f.w v15, v10
  csrr t1, fflags
  sd t1, 32(t3)
  csrwi fflags, 0
  vfncvt.x.f.w v16, v10
  csrr t1, fflags
  sd t1, 40(t3)
  csrwi fflags, 0
  vfncvt.f.x.w v17, v8
  csrr t1, fflags
  sd t1, 48(t3)
  csrwi fflags, 0
  vfwcvt.x.f.v v18, v1
  csrr t1, fflags
  sd t1, 56(t3)
  addi t3, t3, 64
  vs8r.v v8, (t3)
  addi t3, t3, 512
  vs8r.v v16, (t3)
  addi t3, t3, 512

  # ESTIMATE TABLES
  # Every entry of both seven-bit tables, then subnormal and large inputs
  csrwi frm, 0
  li t3, DATA_BASE + 0x19000
  li a1, 128
  vsetvli a2, a1, e32, m8, tu, mu
  la a5, recip_inputs
  vle32.v v8, (a5)
  vfrec7.v v16, v8
  vs8r.v v16, (t3)
  la a5, root_inputs
  vle32.v v8, (a5)
  vfrsqrt7.v v16, v8
  addi t3, t3, 512
  vs8r.v v16, (t3)
  vsetivli a2, 16, e32, m1, tu, mu
  la a5, edge_inputs
  vle32.v v1, (a5)
  csrwi frm, 0
  csrwi fflags, 0
  vfrec7.v v2, v1
  vfrsqrt7.v v3, v1
  csrr t1, fflags
  addi t3, t3, 512
  sd t1, 0(t3)
  vs2r.v v2, (t3)
  csrwi frm, 1
  csrwi fflags, 0
  vfrec7.v v2, v1
  vfrsqrt7.v v3, v1
  csrr t1, fflags
  addi t3, t3, 512
  sd t1, 0(t3)
  vs2r.v v2, (t3)
  csrwi frm, 2
  csrwi fflags, 0
  vfrec7.v v2, v1
  vfrsqrt7.v v3, v1
  csrr t1, fflags
  addi t3, t3, 512
  sd t1, 0(t3)
  vs2r.v v2, (t3)
  csrwi frm, 3
  csrwi fflags, 0
  vfrec7.v v2, v1
  vfrsqrt7.v v3, v1
  csrr t1, fflags
  addi t3, t3, 512
  sd t1, 0(t3)
  vs2r.v v2, (t3)
  csrwi frm, 4
  csrwi fflags, 0
  vfrec7.v v2, v1
  vfrsqrt7.v v3, v1
  csrr t1, fflags
  addi t3, t3, 512
  sd t1, 0(t3)
  vs2r.v v2, (t3)
  PV_PASS

PV_EPILOGUE

  .data
  .align 6
rows_32:
  .word 0x3f800000, 0x3f800001, 0xbf800000, 0x800000
  .word 0x800001, 0x7f7fffff, 0x7f800000, 0x7f800001
  .word 0x3fc00000, 0x1, 0x80000000, 0x4b800001
  .word 0x3f800000, 0xff800000, 0x40490fdb, 0x34000000
  .zero 64
  .word 0x33800000, 0x33800000, 0xb3800000, 0x3f000000
  .word 0x3f000000, 0x40000000, 0xff800000, 0x3f800000
  .word 0x3fc00000, 0x3f000000, 0x0, 0x3f000000
  .word 0x3f800000, 0x0, 0x7fc00000, 0x80000000
  .zero 64
  .word 0x3f800000, 0xbf800000, 0x33800000, 0x80800000
  .word 0x1, 0x7f7fffff, 0x3f800000, 0x0
  .word 0xc0100000, 0x80000001, 0x80000000, 0xcb800001
  .word 0xbf800000, 0x7f800000, 0x3f800000, 0x0
  .zero 64
rows_64:
  .dword 0x3ff0000000000000, 0x3ff0000000000001, 0xbff0000000000000, 0x10000000000000
  .dword 0x10000000000001, 0x7fefffffffffffff, 0x7ff0000000000000, 0x7ff0000000000001
  .dword 0x3ff8000000000000, 0x1, 0x8000000000000000, 0x4340000000000001
  .dword 0x3ff0000000000000, 0xfff0000000000000, 0x400921fb54442d18, 0x3cb0000000000000
  .dword 0x3ca0000000000000, 0x3ca0000000000000, 0xbca0000000000000, 0x3fe0000000000000
  .dword 0x3fe0000000000000, 0x4000000000000000, 0xfff0000000000000, 0x3ff0000000000000
  .dword 0x3ff8000000000000, 0x3fe0000000000000, 0x0, 0x3fe0000000000000
  .dword 0x3ff0000000000000, 0x0, 0x7ff8000000000000, 0x8000000000000000
  .dword 0x3ff0000000000000, 0xbff0000000000000, 0x3ca0000000000000, 0x8010000000000000
  .dword 0x1, 0x7fefffffffffffff, 0x3ff0000000000000, 0x0
  .dword 0xc002000000000000, 0x8000000000000001, 0x8000000000000000, 0xc340000000000001
  .dword 0xbff0000000000000, 0x7ff0000000000000, 0x3ff0000000000000, 0x0
recip_inputs:
  .word 0x3f800000, 0x3f810000, 0x3f820000, 0x3f830000, 0x3f840000, 0x3f850000, 0x3f860000, 0x3f870000
  .word 0x3f880000, 0x3f890000, 0x3f8a0000, 0x3f8b0000, 0x3f8c0000, 0x3f8d0000, 0x3f8e0000, 0x3f8f0000
  .word 0x3f900000, 0x3f910000, 0x3f920000, 0x3f930000, 0x3f940000, 0x3f950000, 0x3f960000, 0x3f970000
  .word 0x3f980000, 0x3f990000, 0x3f9a0000, 0x3f9b0000, 0x3f9c0000, 0x3f9d0000, 0x3f9e0000, 0x3f9f0000
  .word 0x3fa00000, 0x3fa10000, 0x3fa20000, 0x3fa30000, 0x3fa40000, 0x3fa50000, 0x3fa60000, 0x3fa70000
  .word 0x3fa80000, 0x3fa90000, 0x3faa0000, 0x3fab0000, 0x3fac0000, 0x3fad0000, 0x3fae0000, 0x3faf0000
  .word 0x3fb00000, 0x3fb10000, 0x3fb20000, 0x3fb30000, 0x3fb40000, 0x3fb50000, 0x3fb60000, 0x3fb70000
  .word 0x3fb80000, 0x3fb90000, 0x3fba0000, 0x3fbb0000, 0x3fbc0000, 0x3fbd0000, 0x3fbe0000, 0x3fbf0000
  .word 0x3fc00000, 0x3fc10000, 0x3fc20000, 0x3fc30000, 0x3fc40000, 0x3fc50000, 0x3fc60000, 0x3fc70000
  .word 0x3fc80000, 0x3fc90000, 0x3fca0000, 0x3fcb0000, 0x3fcc0000, 0x3fcd0000, 0x3fce0000, 0x3fcf0000
  .word 0x3fd00000, 0x3fd10000, 0x3fd20000, 0x3fd30000, 0x3fd40000, 0x3fd50000, 0x3fd60000, 0x3fd70000
  .word 0x3fd80000, 0x3fd90000, 0x3fda0000, 0x3fdb0000, 0x3fdc0000, 0x3fdd0000, 0x3fde0000, 0x3fdf0000
  .word 0x3fe00000, 0x3fe10000, 0x3fe20000, 0x3fe30000, 0x3fe40000, 0x3fe50000, 0x3fe60000, 0x3fe70000
  .word 0x3fe80000, 0x3fe90000, 0x3fea0000, 0x3feb0000, 0x3fec0000, 0x3fed0000, 0x3fee0000, 0x3fef0000
  .word 0x3ff00000, 0x3ff10000, 0x3ff20000, 0x3ff30000, 0x3ff40000, 0x3ff50000, 0x3ff60000, 0x3ff70000
  .word 0x3ff80000, 0x3ff90000, 0x3ffa0000, 0x3ffb0000, 0x3ffc0000, 0x3ffd0000, 0x3ffe0000, 0x3fff0000
root_inputs:
  .word 0x3f800000, 0x3f820000, 0x3f840000, 0x3f860000, 0x3f880000, 0x3f8a0000, 0x3f8c0000, 0x3f8e0000
  .word 0x3f900000, 0x3f920000, 0x3f940000, 0x3f960000, 0x3f980000, 0x3f9a0000, 0x3f9c0000, 0x3f9e0000
  .word 0x3fa00000, 0x3fa20000, 0x3fa40000, 0x3fa60000, 0x3fa80000, 0x3faa0000, 0x3fac0000, 0x3fae0000
  .word 0x3fb00000, 0x3fb20000, 0x3fb40000, 0x3fb60000, 0x3fb80000, 0x3fba0000, 0x3fbc0000, 0x3fbe0000
  .word 0x3fc00000, 0x3fc20000, 0x3fc40000, 0x3fc60000, 0x3fc80000, 0x3fca0000, 0x3fcc0000, 0x3fce0000
  .word 0x3fd00000, 0x3fd20000, 0x3fd40000, 0x3fd60000, 0x3fd80000, 0x3fda0000, 0x3fdc0000, 0x3fde0000
  .word 0x3fe00000, 0x3fe20000, 0x3fe40000, 0x3fe60000, 0x3fe80000, 0x3fea0000, 0x3fec0000, 0x3fee0000
  .word 0x3ff00000, 0x3ff20000, 0x3ff40000, 0x3ff60000, 0x3ff80000, 0x3ffa0000, 0x3ffc0000, 0x3ffe0000
  .word 0x40000000, 0x40020000, 0x40040000, 0x40060000, 0x40080000, 0x400a0000, 0x400c0000, 0x400e0000
  .word 0x40100000, 0x40120000, 0x40140000, 0x40160000, 0x40180000, 0x401a0000, 0x401c0000, 0x401e0000
  .word 0x40200000, 0x40220000, 0x40240000, 0x40260000, 0x40280000, 0x402a0000, 0x402c0000, 0x402e0000
  .word 0x40300000, 0x40320000, 0x40340000, 0x40360000, 0x40380000, 0x403a0000, 0x403c0000, 0x403e0000
  .word 0x40400000, 0x40420000, 0x40440000, 0x40460000, 0x40480000, 0x404a0000, 0x404c0000, 0x404e0000
  .word 0x40500000, 0x40520000, 0x40540000, 0x40560000, 0x40580000, 0x405a0000, 0x405c0000, 0x405e0000
  .word 0x40600000, 0x40620000, 0x40640000, 0x40660000, 0x40680000, 0x406a0000, 0x406c0000, 0x406e0000
  .word 0x40700000, 0x40720000, 0x40740000, 0x40760000, 0x40780000, 0x407a0000, 0x407c0000, 0x407e0000
edge_inputs:
  .word 0x1, 0x200000, 0x400000, 0x600000, 0x7fffff, 0x7e800000, 0x7f000000, 0x7effffff
  .word 0x80000001, 0x80400000, 0xfe800000, 0x7f800001, 0x7fc00000, 0xff800000, 0x80000000, 0x0
