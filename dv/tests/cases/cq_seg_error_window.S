.include "pv_env.inc"
PV_PROLOGUE 0x510e527fade682d1

  # SOURCES
  li a1, 64
  vsetvli a2, a1, e32, m8, ta, ma
  li s0, DATA_BASE
  vle32.v v16, (s0)
  li s0, DATA_BASE + 0x1000
  vle32.v v24, (s0)
  csrr t2, vl

  # Eight independent LMUL 8 divides commit at once and fill the window
  # while they run.
  .rept 8
  vfdiv.vv v0, v16, v24
  .endr

  # With 0x801ffff8 bad, the segment load traps at segment 10 on PV-E and at
  # segment 8 on PV-A, whose beat is 32 bytes wide. It traps in the dispatch
  # queue on PV-A and holds its slot on PV-E.
  li a1, 16
  vsetvli a2, a1, e32, m2, ta, ma
  li s1, 0x801fff80
  vlseg3e32.v v4, (s1)
  vadd.vv v10, v4, v6
  PV_PASS

PV_EPILOGUE
