.include "pv_env.inc"
.include "pv_window.inc"

# Marks the destinations, so that elements a load must not write keep a
# known value
.macro MARK
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  vmv.v.x v8, s4
  vmv.v.x v12, s4
  vmv.v.x v4, s4
.endm

# An add behind the load reads its destination, and both groups are then
# stored whole at s5
.macro AFTER_LOAD
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  vadd.vv v12, v8, v8
  vse32.v v8, (s5)
  addi s5, s5, 128
  vse32.v v12, (s5)
  addi s5, s5, 128
.endm

PV_PROLOGUE 0x510e527fade682d1

  csrr s11, vlenb
  addi s11, s11, -64
  li s4, 0x0badcafe
  li s5, DATA_BASE + 0x1c000

  # SOURCES
  li t0, DATA_BASE
  li t1, DATA_BASE + 0x1000
  vsetvli a2, zero, e8, m8, ta, ma
  vle8.v v16, (t0)
  vle8.v v24, (t1)

  # UNIT-STRIDE LOAD
  # With the beat at DATA_BASE + 0x3040 bad, the load traps with cause 5 at
  # element 16 while the FP work runs, on PV-A in the dispatch queue and on
  # PV-E in its slot. Elements 0 to 15 are written after the response. The
  # handler skips the load, and the add behind it runs again.
  MARK
  FP_WINDOW
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  li s2, DATA_BASE + 0x3000
  vle32.v v8, (s2)
  AFTER_LOAD

  # SEGMENT LOAD
  # With the beat at DATA_BASE + 0x4020 bad, the three-field load traps in
  # the queue at field 2 of segment 2 (vstart 2), with fields 0 and 1 of
  # segment 2 written. With DATA_BASE + 0x4040 bad it traps at field 1 of
  # segment 5, in the queue on PV-A and in its slot on PV-E.
  MARK
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e32, m1, tu, mu
  li s2, DATA_BASE + 0x4000
  vlseg3e32.v v4, (s2)
  vadd.vv v7, v4, v6
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  vse32.v v4, (s5)
  addi s5, s5, 128

  # WHOLE-REGISTER LOAD
  # With the beat at DATA_BASE + 0x6020 bad, it traps in the queue at
  # element 8.
  MARK
  FP_WINDOW
  li s2, DATA_BASE + 0x6000
  vl2re32.v v8, (s2)
  AFTER_LOAD

  # STRIDED LOAD
  # With the beat at DATA_BASE + 0x7040 bad, it traps at element 8, in the
  # queue on PV-A and in its slot on PV-E.
  MARK
  FP_WINDOW
  li a1, 16
  vsetvli a2, a1, e32, m4, tu, mu
  li s2, DATA_BASE + 0x7000
  li t0, 8
  vlse32.v v8, (s2), t0
  AFTER_LOAD
  PV_PASS

PV_EPILOGUE
