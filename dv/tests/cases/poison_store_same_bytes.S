.include "pv_env.inc"
PV_PROLOGUE 0x3c6ef372fe94f82b

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x2000
  li s2, DATA_BASE + 0x2040

  # STORE DATA IN TWO REGISTERS
  li a1, 8
  vsetvli a2, a1, e64, m1, ta, ma
  vle64.v v4, (s0)
  vadd.vi v4, v4, 3
  vmv.v.v v5, v4
  csrr t0, vl

  # A DROPPED ELEMENT, THEN THE SAME BYTES FROM A CLEAN COPY
  # The list poisons word 1 of v4 in every copy when the first store is
  # accepted, so that store drops element 1 and logs the drop. The second
  # store puts the same value there, and its write is the only one of those
  # bytes.
poisoned_store:
  vse64.v v4, (s1)
  vse64.v v5, (s1)

  # THE SAME WITH A LOAD BETWEEN THE STORES
  # Word 1 of v4 now holds poison in every copy. The load reads the bytes
  # that the first store drops, so the write that follows is the second
  # store's.
  vse64.v v4, (s2)
  vle64.v v6, (s2)
  vse64.v v5, (s2)
  vle64.v v7, (s1)
  vadd.vv v7, v7, v6

  # v4 is rewritten whole before the register dump.
  vmv.v.i v4, 0
  PV_PASS

PV_EPILOGUE
