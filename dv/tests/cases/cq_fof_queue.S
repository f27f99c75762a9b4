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

PV_PROLOGUE 0x5be0cd19137e2179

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

  # FAULT AT ELEMENT 0 PAST THE END OF RAM
  # The load traps, the handler skips it, and vl stays 32.
  MARK
  FP_WINDOW
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  li s2, NOMEM_BASE
  vle32ff.v v8, (s2)
  AFTER_FOF

  # FAULT AT ELEMENT 0 ON AN UNMAPPED PAGE
  # The handler maps the page and the load restarts with vl 32.
  MARK
  PV_UNMAP DATA_BASE + 0x3000
  FP_WINDOW
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  li s2, DATA_BASE + 0x3000
  vle32ff.v v8, (s2)
  AFTER_FOF

  # FAULT AT ELEMENT 20 PAST THE END OF RAM
  # vl becomes 20 without a trap while the reads of elements 0 to 19 are
  # still in flight. Elements 20 to 31 keep the mark.
  MARK
  FP_WINDOW
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  li s2, NOMEM_BASE - 80
  vle32ff.v v8, (s2)
  AFTER_FOF

  # FAULT AT ELEMENT 24 ON AN UNMAPPED PAGE
  # vl becomes 24 in PV-A. The page stays unmapped, because nothing traps.
  MARK
  PV_UNMAP DATA_BASE + 0x9000
  FP_WINDOW
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  li s2, DATA_BASE + 0x9000 - 96
  vle32ff.v v8, (s2)
  AFTER_FOF

  # ELEMENT 0 INACTIVE, ELEMENT 1 FAULTS
  # Element 0 is not the faulting one, so vl becomes 1 without a trap.
  MARK
  li t0, -2
  vmv.s.x v0, t0
  FP_WINDOW
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  li s2, NOMEM_BASE - 4
  vle32ff.v v8, (s2), v0.t
  AFTER_FOF

  # TRIMMED BY A READ ERROR
  # The list makes the beat at DATA_BASE + 0x6040 answer with an error, so
  # vl becomes 16 while the reads of the later beats are in flight, and the
  # add shows it. The LMUL 8 load behind needs the buffer space of those
  # beats back.
  MARK
  FP_WINDOW
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  li s2, DATA_BASE + 0x6000
  vle32ff.v v8, (s2)
  vadd.vv v12, v8, v8
  vsetvli a2, zero, e8, m8, ta, ma
  li t0, DATA_BASE + 0x7000
  vle8.v v16, (t0)
  li t0, DATA_BASE + 0x1a000
  vse8.v v16, (t0)
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  vse32.v v8, (s5)
  addi s5, s5, 128
  vse32.v v12, (s5)
  PV_PASS

PV_EPILOGUE
