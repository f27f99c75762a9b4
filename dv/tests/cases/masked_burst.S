.include "pv_env.inc"
PV_PROLOGUE 0x7953a6f252e6b439

  # THREE ELEMENTS IN FOUR ACTIVE
  li a1, 8
  vsetvli a2, a1, e64, m1, tu, mu
  li t1, 0x7777777777777777
  vmv.v.x v0, t1

  # MASKED LOAD AND STORE OF 512 BYTES, FOUR BURSTS EACH
  li a1, 128
  vsetvli a2, a1, e32, m8, tu, mu
  li s0, DATA_BASE + 0x1000
  vle32.v v8, (s0), v0.t
  li s1, DATA_BASE + 0x3000
  vse32.v v8, (s1), v0.t

  # ELEMENTS 256 TO 511 INACTIVE ON AN UNMAPPED PAGE
  # Only the active half is read or written, two bursts each, and the
  # unmapped page never faults.
  vmv.v.i v0, 0
  li a1, 4
  vsetvli a2, a1, e64, m1, tu, mu
  li t1, -1
  vmv.v.x v0, t1
  li a1, 512
  vsetvli a2, a1, e8, m8, tu, mu
  PV_UNMAP DATA_BASE + 0x6000
  li s0, DATA_BASE + 0x6000 - 256
  vle8.v v16, (s0), v0.t
  PV_UNMAP DATA_BASE + 0x8000
  li s1, DATA_BASE + 0x8000 - 256
  vse8.v v16, (s1), v0.t
  PV_PASS

PV_EPILOGUE
