.include "pv_env.inc"
PV_PROLOGUE 0x3c6ef372fe94f82b

  li s0, DATA_BASE
  li s1, NOMEM_BASE - 32

  # STORE DATA
  li a1, 8
  vsetvli a2, a1, e64, m1, ta, ma
  vle64.v v4, (s0)
  vadd.vi v4, v4, 3
  csrr t0, vl

  # A STORE WITH A POISONED DATA WORD THAT FAULTS AT ELEMENT 4
  # The list poisons word 1 of v4 in every copy when the store is accepted.
  # Elements 0, 2 and 3 are written, element 1 is dropped and logged, and
  # element 4 takes an access fault at the end of RAM. The end event of the
  # trapped store cannot wait for the dropped element, because it never
  # leaves.
poisoned_store:
  vse64.v v4, (s1)

  # READ BACK BELOW THE FAULT
  li a1, 4
  vsetvli a2, a1, e64, m1, ta, ma
  vle64.v v5, (s1)
  vadd.vv v6, v5, v5

  # v4 is rewritten whole before the register dump.
  li a1, 8
  vsetvli a2, a1, e64, m1, ta, ma
  vmv.v.i v4, 0
  PV_PASS

PV_EPILOGUE
