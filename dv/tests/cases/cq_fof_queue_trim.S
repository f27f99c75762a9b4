.include "pv_env.inc"

# An LMUL 8 FP64 divide and seven FP instructions behind it commit at once
# and fill the window while they still run.
.macro FP_WINDOW
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  vle64.v v16, (s0)
  vle64.v v24, (s1)
  vfdiv.vv v24, v16, v24
  vsetvli a2, a1, e64, m1, ta, ma
  vfadd.vv v1, v16, v17
  vfadd.vv v1, v17, v18
  vfadd.vv v1, v18, v19
  vfadd.vv v1, v19, v20
  vfadd.vv v1, v20, v21
  vfadd.vv v1, v21, v22
  vfadd.vv v1, v22, v23
.endm

PV_PROLOGUE 0x6c0e5b1d93a4f217

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s2, DATA_BASE + 0x10000
  PV_UNMAP DATA_BASE + 0x5000
  PV_UNMAP DATA_BASE + 0x7000

  # TRIM AT ELEMENT 20 IN THE DISPATCH QUEUE
  # The younger add and store run with the trimmed vl.
  FP_WINDOW
  li a1, 32
  vsetvli a2, a1, e32, m4, ta, ma
  li t1, DATA_BASE + 0x5000 - 80
  vle32ff.v v8, (t1)
  csrr t2, vl
  sd t2, 0(s2)
  vadd.vv v12, v8, v8
  vse32.v v12, (s2)
  li t3, 20
  bne t2, t3, 9f

  # TRAP AT ELEMENT 0 IN THE DISPATCH QUEUE
  # The handler maps the page and the load restarts with vl 32.
  FP_WINDOW
  li a1, 32
  vsetvli a2, a1, e32, m4, ta, ma
  li t1, DATA_BASE + 0x7000
  vle32ff.v v8, (t1)
  csrr t2, vl
  sd t2, 8(s2)
  vadd.vv v12, v8, v8
  addi t4, s2, 256
  vse32.v v12, (t4)
  li t3, 32
  bne t2, t3, 9f

  # SEGMENT TRIM AT SEGMENT 5 IN THE DISPATCH QUEUE
  # Segment 5 starts the unmapped page. A fault at a later field of a segment
  # is left out, because Spike writes the fields before it.
  PV_UNMAP DATA_BASE + 0x9000
  FP_WINDOW
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  li t1, DATA_BASE + 0x9000 - 40
  vlseg2e32ff.v v4, (t1)
  csrr t2, vl
  sd t2, 16(s2)
  vadd.vv v6, v4, v5
  addi t4, s2, 512
  vse32.v v6, (t4)
  li t3, 5
  bne t2, t3, 9f
  PV_PASS
9:
  PV_FAIL 1

PV_EPILOGUE
