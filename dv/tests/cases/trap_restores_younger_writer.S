.include "pv_env.inc"
PV_PROLOGUE 0x1f83d9abfb41bd6b

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s2, DATA_BASE + 0x7000 - 32
  PV_UNMAP DATA_BASE + 0x7000

  # OLD VALUE OF THE SUM
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  li t1, 0x5a5a5a5a
  vmv.v.x v8, t1

  # A LONG DIVIDE AND A SCALAR MOVE OF ITS LAST REGISTER
  # With rd x0 the core does not wait for the move, which stays uncommitted
  # until the divide writes v23.
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  vle64.v v16, (s0)
  vle64.v v24, (s1)
  vfdiv.vv v16, v16, v24
  vsetvli a2, a1, e64, m1, ta, ma
  vmv.x.s x0, v23

  # LOAD FAULTING AT ELEMENT 8 AND A CHAINED SUM
  # The sum writes group 0 of v8 through the undo log long before the move
  # commits. The load then traps in the cycle it reaches the commit point,
  # and the sum, which becomes the oldest uncommitted instruction in that
  # cycle, must still be restored.
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  vle32.v v4, (s2)
  vadd.vv v8, v4, v4
  vse32.v v8, (s0)
  PV_PASS

PV_EPILOGUE
