.include "pv_env.inc"
PV_PROLOGUE 0x61c0d2e4f7a83b19

  # vl is 16 in both builds. Pages A to D follow DATA_BASE + 0x3000.
  li t1, 0x0badcafe
  li a1, 16
  vsetvli a2, a1, e32, m2, tu, mu
  vmv.v.x v8, t1
  vmv.v.x v10, t1
  vmv.v.x v12, t1

  # UNORDERED LOAD, FAULT AT ELEMENT 5
  # Indices hit page A several times, cross to B and C and come back. B is
  # unmapped, so element 5 traps first and the load restarts from it.
  la a0, pages_index32
  vle32.v v16, (a0)
  PV_UNMAP DATA_BASE + 0x4000
  li s0, DATA_BASE + 0x3000
  vluxei32.v v8, (s0), v16

  # ORDERED LOAD, 16-BIT INDICES, FAULT AT ELEMENT 9
  li a1, 16
  vsetvli a2, a1, e16, m1, tu, mu
  la a0, pages_index16
  vle16.v v20, (a0)
  vsetvli a2, a1, e32, m2, tu, mu
  PV_UNMAP DATA_BASE + 0x6000
  li s0, DATA_BASE + 0x3000
  vloxei16.v v24, (s0), v20

  # UNORDERED STORE, FAULT AT ELEMENT 11
  # Element 11 lands past the end of RAM, so the handler skips the store and
  # only elements 0 to 10 reach memory.
  li a1, 16
  vsetvli a2, a1, e32, m2, tu, mu
  la a0, store_index32
  vle32.v v16, (a0)
  vid.v v12
  vadd.vx v12, v12, t1
  li s0, DATA_BASE + 0x8000
  vsuxei32.v v12, (s0), v16

  # ORDERED STORE, 8-BIT INDICES, FAULT AT ELEMENT 3
  li a1, 8
  la a0, store_index8
  vsetvli a2, a1, e8, mf4, tu, mu
  vle8.v v3, (a0)
  vsetvli a2, a1, e32, m1, tu, mu
  vid.v v4
  li s0, NOMEM_BASE - 0x80
  vsoxei8.v v4, (s0), v3

  # INDICES ARE ZERO-EXTENDED
  # Each base sits below the data by the largest index of its width, so a
  # sign-extended index would leave RAM.
  li a1, 4
  vsetvli a2, a1, e8, m1, tu, mu
  vmv.v.i v1, -8
  li s0, DATA_BASE + 0x9000 - 0xf8
  vluxei8.v v2, (s0), v1
  vsetvli a2, a1, e16, m1, tu, mu
  vmv.v.i v1, -8
  li s0, DATA_BASE + 0x9000 - 0xfff8
  vluxei16.v v5, (s0), v1
  vsoxei16.v v5, (s0), v1
  vsetvli a2, a1, e32, m1, tu, mu
  vmv.v.i v1, -8
  li s0, DATA_BASE + 0x9000 - 0xfffffff8
  vluxei32.v v6, (s0), v1
  vsuxei32.v v2, (s0), v1

  # A 64-BIT INDEX WRAPS AROUND THE ADDRESS SPACE
  vsetvli a2, a1, e32, m1, tu, mu
  li t2, -64
  vmv.v.x v1, t2
  vsetvli a2, a1, e16, mf2, tu, mu
  vid.v v7
  vsll.vi v7, v7, 2
  vsetvli a2, a1, e32, m1, tu, mu
  vzext.vf2 v9, v7
  li s0, DATA_BASE + 0x9040
  vsetvli a2, a1, e64, m2, tu, mu
  vsext.vf2 v14, v1
  vsetvli a2, a1, e32, m1, tu, mu
  vluxei64.v v7, (s0), v14
  vsoxei64.v v9, (s0), v14

  # MASKED-OFF ELEMENTS ON BAD ADDRESSES TAKE NO TRAP
  # Elements 2 and 5 point past the end of RAM and to an unmapped region,
  # and the mask leaves them out.
  li a1, 8
  vsetvli a2, a1, e8, m1, tu, mu
  li t2, 0xdb
  vmv.s.x v0, t2
  vsetvli a2, a1, e32, m1, tu, mu
  la a0, masked_index32
  vle32.v v1, (a0)
  li s0, DATA_BASE
  vluxei32.v v2, (s0), v1, v0.t
  vloxei32.v v3, (s0), v1, v0.t
  vid.v v4
  vsuxei32.v v4, (s0), v1, v0.t
  vsoxei32.v v4, (s0), v1, v0.t
  li s1, DATA_BASE + 0xa000
  vle32.v v5, (s1)

  # NO ELEMENT TO ACCESS
  # Every index points past the end of RAM, but vl is 0 or vstart is at or
  # past vl.
  vsetvli a2, a1, e32, m1, tu, mu
  li t2, NOMEM_BASE - DATA_BASE
  vmv.v.x v1, t2
  li t0, 8
  csrw vstart, t0
  vluxei32.v v2, (s0), v1
  li t0, 9
  csrw vstart, t0
  vsoxei32.v v4, (s0), v1
  vsetivli a2, 0, e32, m1, tu, mu
  vloxei32.v v3, (s0), v1
  vsuxei32.v v4, (s0), v1
  PV_PASS

PV_EPILOGUE

  .data
  .align 6
pages_index32:
  .word 0x000, 0x040, 0xffc, 0x100, 0x2000, 0x1ffc, 0x004, 0x1000
  .word 0x2ffc, 0xfc0, 0x1800, 0x008, 0x2000, 0x000, 0x1004, 0xff8
pages_index16:
  .hword 0x0008, 0x0ff8, 0x1000, 0x0000, 0x1ff8, 0x2000, 0x0ff8, 0x0010
  .hword 0x1008, 0x3008, 0x3ff8, 0x0010, 0x2ff8, 0x0ff8, 0x0000, 0x3000
store_index32:
  .word 0x000, 0x004, 0x008, 0xffc, 0x1000, 0x0fc, 0x010, 0x2000
  .word 0x1ffc, 0x014, 0x1004, NOMEM_BASE - DATA_BASE - 0x8000, 0x018, 0x01c, 0x020, 0x024
store_index8:
  .byte 0x08, 0x10, 0x78, 0x80, 0x00, 0x18, 0x20, 0x28
  .align 3
masked_index32:
  .word 0x9000, 0x9008, NOMEM_BASE - DATA_BASE, 0x9010, 0xa000, NOMAP_BASE - DATA_BASE, 0xa008, 0xa010
