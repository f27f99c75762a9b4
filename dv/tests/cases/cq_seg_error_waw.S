.include "pv_env.inc"
PV_PROLOGUE 0x510e527fade682d1

  # SOURCES
  vsetvli t0, zero, e32, m8, ta, ma
  li s0, DATA_BASE
  vle32.v v16, (s0)
  li s0, DATA_BASE + 0x1000
  vle32.v v24, (s0)
  csrr t2, vl

  # Eight LMUL 8 divides into v8 to v15 commit at once and fill the window.
  # On PV-E they leave it one at a time and the load below takes its slot
  # before its read error returns.
  .rept 8
  vfdiv.vv v8, v16, v24
  .endr

  # SEGMENT LOAD
  # Fields 0 to 2 go to v4, v6 and v8, so the writes of the segments before
  # the error wait for the last divide to write v8 and v9. With 0x801ffff8
  # bad it traps at segment 10 on PV-E and segment 8 on PV-A.
  vsetvli t0, zero, e32, m2, ta, ma
  li a1, 0x801fff80
  vlseg3e32.v v4, (a1)
  vadd.vv v2, v4, v8
  PV_PASS

PV_EPILOGUE
