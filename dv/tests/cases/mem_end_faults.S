.include "pv_env.inc"
PV_PROLOGUE 0x6ed0a4a673cf256d

  # Access faults at the end of RAM, which are range faults in PV-E. vl is 8
  # in both builds.
  li t1, 0x0badcafe
  li a1, 8
  vsetvli a2, a1, e32, m1, tu, mu
  vmv.v.x v4, t1
  vmv.v.x v5, t1
  vmv.v.x v6, t1
  li s2, DATA_BASE + 0x800

  # FIELD 2 OF SEGMENT 5 AT THE END
  # Fields 0 and 1 of segment 5 are written and the trap names segment 5.
  li s0, NOMEM_BASE - 12 * 5 - 8
  vlseg3e32.v v4, (s0)

  # FAULT-ONLY-FIRST TRIMS VL TO 5
  li s0, NOMEM_BASE - 20
  vle32ff.v v8, (s0)
  csrr t0, vl
  sd t0, 0(s2)
  li t2, 5
  bne t0, t2, 9f

  # FAULT-ONLY-FIRST TRAPS AT ELEMENT 0
  # The handler skips the load, so vl stays 8.
  li a1, 8
  vsetvli a2, a1, e32, m1, tu, mu
  li s0, NOMEM_BASE
  vle32ff.v v9, (s0)
  csrr t0, vl
  sd t0, 8(s2)
  li t2, 8
  bne t0, t2, 9f

  # ORDERED INDEXED STORE WITH REPEATED INDICES UP TO THE END
  # Elements 0 to 3 write two words in element order and element 4 faults.
  la a0, end_index
  vle32.v v10, (a0)
  li a0, DATA_BASE + 0x100
  vle32.v v11, (a0)
  li s0, NOMEM_BASE - 8
  vsoxei32.v v11, (s0), v10

  # STRIDED SEGMENT STORE, FIELD 1 OF SEGMENT 3 AT THE END
  li s1, 64
  li s0, NOMEM_BASE - 64 * 3 - 4
  vssseg2e32.v v4, (s0), s1

  li s0, NOMEM_BASE - 32
  vle32.v v12, (s0)
  PV_PASS
9:
  PV_FAIL 1

PV_EPILOGUE

  .data
  .align 6
end_index:
  .word 0, 4, 0, 4, 8, 4, 0, 8
