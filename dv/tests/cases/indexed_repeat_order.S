.include "pv_env.inc"
PV_PROLOGUE 0x2f4a9c1d7e03b865

  # Stores with repeated indices write in element order, ordered or not, so
  # the last active element on a byte is the one left in memory.
  li a1, 16
  vsetvli a2, a1, e8, m1, tu, mu
  vid.v v1
  vadd.vi v1, v1, 1
  vmv.v.i v2, 0
  li s0, DATA_BASE + 0x1000

  # ALL ELEMENTS ON ONE BYTE
  vsoxei8.v v1, (s0), v2
  vsuxei8.v v1, (s0), v2
  addi s1, s0, 1
  vsuxei8.v v1, (s1), v2

  # LAST ACTIVE ELEMENT WINS
  li t2, 0x2f7b
  vsetvli a2, a1, e16, m1, tu, mu
  vmv.s.x v0, t2
  vsetvli a2, a1, e8, m1, tu, mu
  addi s1, s0, 2
  vsoxei8.v v1, (s1), v2, v0.t
  addi s1, s0, 3
  vsuxei8.v v1, (s1), v2, v0.t

  # REPEATS OF WIDER ELEMENTS
  li a1, 5
  vsetvli a2, a1, e8, mf4, tu, mu
  la a0, overlap_index
  vle8.v v3, (a0)
  vsetvli a2, a1, e32, m1, tu, mu
  li t1, 0x11111111
  vid.v v4
  vmul.vx v4, v4, t1
  li s1, DATA_BASE + 0x1040
  vsoxei8.v v4, (s1), v3
  li s1, DATA_BASE + 0x1080
  vsuxei8.v v4, (s1), v3

  # REPEATS BEFORE A FAULT
  # Element 6 is past the end of RAM. Elements 0 to 5 alternate between two
  # words, so each word holds the last of its elements below 6.
  li a1, 8
  vsetvli a2, a1, e16, mf2, tu, mu
  la a0, fault_index
  vle16.v v5, (a0)
  vsetvli a2, a1, e32, m1, tu, mu
  vid.v v6
  vadd.vx v6, v6, t1
  li s1, NOMEM_BASE - 0x100
  vsoxei16.v v6, (s1), v5
  li s1, NOMEM_BASE - 0x40
  vsuxei16.v v6, (s1), v5

  # LOADS OF REPEATED INDICES
  li a1, 16
  vsetvli a2, a1, e8, m1, tu, mu
  vloxei8.v v8, (s0), v2
  vluxei8.v v9, (s0), v1
  li s1, DATA_BASE + 0x1040
  vsetvli a2, a1, e32, m1, tu, mu
  vle32.v v10, (s1)
  li s1, DATA_BASE + 0x1080
  vle32.v v11, (s1)
  li s1, NOMEM_BASE - 0x100
  vle32.v v12, (s1)
  li s1, NOMEM_BASE - 0x40
  vle32.v v13, (s1)
  PV_PASS

PV_EPILOGUE

  .data
  .align 6
overlap_index:
  .byte 0, 4, 8, 4, 0
  .align 3
fault_index:
  .hword 0x00, 0x04, 0x00, 0x04, 0x04, 0x00, 0x100, 0x00
