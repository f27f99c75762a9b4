.include "pv_env.inc"
.include "pv_window.inc"

# Marks the destination and the reader's group, so that elements the load
# must not write keep a known value
.macro MARK
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  vmv.v.x v8, s4
  vmv.v.x v12, s4
.endm

# A vsetvli that keeps vl waits for the final vl, and an add under it reads
# the destination at once. Both groups are then stored whole, and vl is
# kept at s6.
.macro AFTER_FOF
  vsetvli zero, zero, e32, m4, tu, mu
  vadd.vv v12, v8, v8
  csrr t0, vl
  sd t0, 0(s6)
  addi s6, s6, 8
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  vse32.v v8, (s5)
  addi s5, s5, 128
  vse32.v v12, (s5)
  addi s5, s5, 128
.endm

PV_PROLOGUE 0x6a09e667a54ff53a

  csrr s11, vlenb
  addi s11, s11, -64
  li s4, 0x0badcafe
  li s5, DATA_BASE + 0x1c000
  li s6, DATA_BASE + 0x1b000

  # SOURCES
  li t0, DATA_BASE
  li t1, DATA_BASE + 0x1000
  vsetvli a2, zero, e8, m8, ta, ma
  vle8.v v16, (t0)
  vle8.v v24, (t1)
  csrr t0, vstart

  # READ ERROR AT ELEMENT 0
  # With the beat at DATA_BASE + 0x3000 bad, the load traps with cause 5 and
  # vstart 0 while the FP work still runs. The handler skips it, so vl stays
  # 32 and the destination keeps the mark.
  MARK
  FP_WINDOW
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  li s2, DATA_BASE + 0x3000
  vle32ff.v v8, (s2)
  AFTER_FOF

  # READ ERROR AT ELEMENT 24
  # With the beat at DATA_BASE + 0x5060 bad, vl becomes 24 without a trap
  # and elements 24 to 31 keep the mark.
  MARK
  FP_WINDOW
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  li s2, DATA_BASE + 0x5000
  vle32ff.v v8, (s2)
  AFTER_FOF

  # READ ERROR IN THE BEAT OF AN INACTIVE ELEMENT 0
  # With the beat at DATA_BASE + 0x7000 bad, the first active element with
  # a byte in it is element 1, so vl becomes 1 without a trap.
  MARK
  li t0, -2
  vmv.s.x v0, t0
  FP_WINDOW
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  li s2, DATA_BASE + 0x7000
  vle32ff.v v8, (s2), v0.t
  AFTER_FOF
  PV_PASS

PV_EPILOGUE
