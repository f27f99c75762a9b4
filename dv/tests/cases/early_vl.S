.include "pv_env.inc"
PV_PROLOGUE 0xe9b5dba58189dbbc

  # STRIP-MINED SUM, VL USED BY SCALAR CODE AT ONCE
  li s0, DATA_BASE
  li s1, DATA_BASE + 0x8000
  li s2, 1000
  li s4, 0
1:
  vsetvli t0, s2, e32, m2, ta, ma
  add s4, s4, t0
  vle32.v v2, (s0)
  vle32.v v4, (s1)
  vadd.vv v4, v4, v2
  vse32.v v4, (s1)
  slli t1, t0, 2
  add s0, s0, t1
  add s1, s1, t1
  sub s2, s2, t0
  bnez s2, 1b
  li t1, 1000
  bne s4, t1, 9f

  # VSETVL AFTER A LOAD THAT TRAPS
  # The early vl is void, so the vsetvli runs again after the handler.
  PV_UNMAP DATA_BASE + 0x13000
  li s0, DATA_BASE + 0x13000 - 24
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  vle32.v v6, (s0)
  li a1, 5
  vsetvli a3, a1, e64, m1, ta, ma
  add s5, a3, a2
  li t1, 21
  bne s5, t1, 9f

  # VSETVL AFTER AN ILLEGAL INSTRUCTION
  # v7 is not a legal LMUL 2 group.
  li a1, 16
  vsetvli a2, a1, e32, m2, ta, ma
  vadd.vv v7, v8, v10
  li a1, 33
  vsetvli a3, a1, e8, mf2, ta, ma
  li t1, 32
  bne a3, t1, 9f

  # VL FROM X0 FORMS
  vsetvli a4, x0, e16, m4, ta, ma
  li t1, 128
  bne a4, t1, 9f
  vsetvli x0, x0, e32, m8, ta, ma
  csrr a5, vl
  bne a5, t1, 9f
  PV_PASS
9:
  PV_FAIL 1

PV_EPILOGUE
