.include "pv_env.inc"
PV_PROLOGUE 0xcbbb9d5d629a292a

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  PV_UNMAP DATA_BASE + 0x7000

  # COMMITTED FP WORK IN THE WINDOW
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  vle64.v v8, (s0)
  vle64.v v16, (s1)
  vfdiv.vv v24, v8, v16
  vsetvli a2, a1, e64, m1, ta, ma
  vfadd.vv v1, v16, v17
  vfadd.vv v1, v17, v18
  vfadd.vv v1, v18, v19
  vfadd.vv v1, v19, v20
  vfadd.vv v1, v20, v21
  vfadd.vv v1, v21, v22
  vfadd.vv v1, v22, v23

  # FOUR LMUL 8 LOADS HOLD THE WHOLE LOAD BUFFER
  # They commit in the dispatch queue once their 64 beats are in, and keep
  # the beats until they get slots behind the divide.
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  li t1, DATA_BASE + 0x2000
  vle32.v v8, (t1)
  li t1, DATA_BASE + 0x3000
  vle32.v v16, (t1)
  li t1, DATA_BASE + 0x4000
  vle32.v v24, (t1)
  li t1, DATA_BASE + 0x5000
  vle32.v v0, (t1)

  # A LOAD FAULTING AT ELEMENT 16
  # Its elements 0 to 15 wait for buffer space, so the fault is reported only
  # once the loads ahead drain into the register file.
  li a1, 64
  vsetvli a2, a1, e32, m4, ta, ma
  li s2, DATA_BASE + 0x7000 - 64
  vle32.v v4, (s2)
  vadd.vv v12, v4, v4
  PV_PASS

PV_EPILOGUE
