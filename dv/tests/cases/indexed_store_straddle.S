.include "pv_env.inc"
PV_PROLOGUE 0x923f82a4af194f9c

  # REPEATED INDICES ACROSS AN UNMAPPED PAGE
  li a1, 12
  vsetvli a2, a1, e64, m1, tu, mu
  la a0, straddle_index
  vle64.v v1, (a0)
  la t2, element_index64
  vle64.v v2, (t2)
  vsll.vi v2, v2, 8
  li t1, 0x1111111111111100
  vadd.vx v2, v2, t1
  PV_UNMAP DATA_BASE + 0x3000
  li s0, DATA_BASE + 0x2000
  vsoxei64.v v2, (s0), v1
  li s1, DATA_BASE + 0x2fe0
  vle64.v v3, (s1)

  # SAME AT E32 WITH 16-BIT INDICES
  li a1, 16
  vsetvli a2, a1, e16, m1, tu, mu
  la a0, straddle_index16
  vle16.v v4, (a0)
  li a1, 16
  vsetvli a2, a1, e32, m2, tu, mu
  la t2, element_index32
  vle32.v v6, (t2)
  vadd.vi v6, v6, 1
  PV_UNMAP DATA_BASE + 0x5000
  li s0, DATA_BASE + 0x4000
  vsoxei16.v v6, (s0), v4
  li s1, DATA_BASE + 0x4fe0
  vsetvli a2, a1, e32, m1, tu, mu
  vle32.v v8, (s1)
  PV_PASS

PV_EPILOGUE

  .data
  .align 6
straddle_index:
  .dword 0xff0, 0xff8, 0xff0, 0xff8, 0xff8, 0x1000, 0xff0, 0x1008, 0x1000, 0xff8, 0x1000, 0xff0
straddle_index16:
  .hword 0xff8, 0xffc, 0xffc, 0xff8, 0xffc, 0x1000, 0xff8, 0xffc
  .hword 0x1000, 0x1004, 0xff8, 0x1000, 0xffc, 0x1004, 0x1000, 0xffc
  .align 3
element_index64:
  .set index, 0
  .rept 16
  .dword index
  .set index, index + 1
  .endr
element_index32:
  .set index, 0
  .rept 16
  .word index
  .set index, index + 1
  .endr
