.include "pv_env.inc"
.include "pv_window.inc"

PV_PROLOGUE 0x3c6ef372fe94f82b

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

  # MARKS
  li a1, 8
  vsetvli a2, a1, e32, m1, tu, mu
  vmv.v.x v4, s4
  vmv.v.x v5, s4
  vmv.v.x v6, s4
  vmv.v.x v8, s4

  # SEGMENT LOAD IN THE QUEUE
  # The list makes one beat of the three-field segments at DATA_BASE + 0x4000
  # answer with an error. A beat that starts in segment 0 traps there and
  # the handler skips the load, with the fields of segment 0 before the
  # failing one written. A later beat trims vl to the segment it starts in.
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e32, m1, tu, mu
  li s2, DATA_BASE + 0x4000
  vlseg3e32ff.v v4, (s2)
  vsetvli zero, zero, e32, m1, tu, mu
  vadd.vv v8, v4, v6
  csrr t0, vl
  sd t0, 0(s5)
  PV_PASS

PV_EPILOGUE
