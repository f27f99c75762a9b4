.include "pv_env.inc"
PV_PROLOGUE 0x7137449123ef65cd

  # The faulting load keeps its early beats waiting on long read latency, so
  # the younger accesses translate before the trap. Their misses are then
  # outstanding when the handler repairs the page and shoots down the TLB.
  li a1, 64
  vsetvli a2, a1, e32, m4, ta, ma

  # YOUNGER LOAD MISSES
  PV_UNMAP DATA_BASE + 0x2000
  li s0, DATA_BASE + 0x2000 - 128
  li s1, DATA_BASE + 0x9000
  vle32.v v4, (s0)
  vle32.v v8, (s1)
  vadd.vv v12, v8, v4

  # YOUNGER STRIDED LOAD MISSES ON FOUR PAGES
  PV_UNMAP DATA_BASE + 0x4000
  li s0, DATA_BASE + 0x4000 - 64
  li s1, DATA_BASE + 0xb010
  li s2, 0x1010
  vle32.v v16, (s0)
  li a1, 4
  vsetvli a2, a1, e32, m1, ta, ma
  vlse32.v v20, (s1), s2

  # YOUNGER STORE MISSES
  PV_UNMAP DATA_BASE + 0x6000
  li a1, 64
  vsetvli a2, a1, e32, m4, ta, ma
  li s0, DATA_BASE + 0x6000 - 192
  li s1, DATA_BASE + 0x11000
  vle32.v v24, (s0)
  vse32.v v12, (s1)
  PV_PASS

PV_EPILOGUE
