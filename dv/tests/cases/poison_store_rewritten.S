.include "pv_env.inc"
PV_PROLOGUE 0x3c6ef372fe94f82b

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x2000

  # SOURCES
  li a1, 8
  vsetvli a2, a1, e64, m1, ta, ma
  vle64.v v1, (s0)
  vle64.v v2, (s0)
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  vle64.v v24, (s0)
  csrr t0, vl

  # A POISONED WORD OF THE STORE DATA
  # The list poisons word 0 of v2 in every copy when the vadd is accepted, so
  # the vadd writes word 0 of v8 poisoned. The CSR read waits for that write.
  li a1, 8
  vsetvli a2, a1, e64, m1, ta, ma
poisoned_add:
  vadd.vv v8, v2, v2
  csrr t0, vl

  # A CLEAN REWRITE AFTER THE STORE RETIRES
  # The ordered sum retires at commit and writes element 0 of v8, clean, only
  # once its 64 additions are done, after the store has retired. The store
  # reads v8 after that write, so the word it stores is clean.
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  vfredosum.vs v8, v24, v1
  vs1r.v v8, (s1)
  vle64.v v16, (s1)

  # v2 is rewritten whole before the register dump.
  li a1, 8
  vsetvli a2, a1, e64, m1, ta, ma
  vmv.v.i v2, 0
  PV_PASS

PV_EPILOGUE
