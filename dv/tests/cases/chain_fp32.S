.include "pv_env.inc"
PV_PROLOGUE 0x510e527fade682d1

  # OPERANDS
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s2, DATA_BASE + 0x2000
  vle32.v v16, (s1)
  vle32.v v24, (s2)

  # CHAINED LOAD, MULTIPLY-ADD AND STORE
  # The last write beat is timed against the last read beat, which belongs
  # to this load because the operand loads are older.
  vle32.v v8, (s0)
  vfmacc.vv v16, v8, v24
  vse32.v v16, (s1)
  PV_PASS

PV_EPILOGUE
