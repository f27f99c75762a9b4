.include "pv_env.inc"
PV_PROLOGUE 0x57b0e2c9a4f1836d

  # Elements that straddle a page. A trap names the element's own address
  # whichever half faults, and the element is not written.
  li t1, 0x0badcafe
  li a1, 8
  vsetvli a2, a1, e32, m1, tu, mu
  vmv.v.x v2, t1
  vmv.v.x v3, t1
  vmv.v.x v4, t1
  vid.v v8
  vadd.vx v8, v8, t1

  # LOAD, SECOND HALF OF ELEMENT 3 UNMAPPED
  la a0, straddle_index
  vle32.v v1, (a0)
  PV_UNMAP DATA_BASE + 0x3000
  li s0, DATA_BASE + 0x2000
  vluxei32.v v2, (s0), v1

  # LOAD, FIRST HALF OF ELEMENT 3 UNMAPPED
  la a0, straddle_index_low
  vle32.v v1, (a0)
  PV_UNMAP DATA_BASE + 0x5000
  li s0, DATA_BASE + 0x4000
  vloxei32.v v3, (s0), v1
  la a0, straddle_index
  vle32.v v1, (a0)

  # STORE, SECOND HALF OF ELEMENT 3 PAST THE END OF RAM
  # The trap is skipped, so no byte of element 3 or later is written.
  li s0, NOMEM_BASE - 0x1000
  vsoxei32.v v8, (s0), v1
  li s1, NOMEM_BASE - 32
  vle32.v v4, (s1)

  PV_PASS

PV_EPILOGUE

  .data
  .align 6
straddle_index:
  .word 0x000, 0x100, 0x800, 0xffe, 0x010, 0x020, 0x030, 0x040
straddle_index_low:
  .word 0x000, 0x100, 0x800, 0x1ffe, 0x010, 0x020, 0x030, 0x040
