.include "pv_env.inc"
PV_PROLOGUE 0x6a09e667f3bcc908

  # With +seed=1 and +bad_beats=1 the harness answers SLVERR for the beat at
  # DATA_BASE + 0x6f60 only, so this address and the seed must change together.
  .equ BAD_BEAT, DATA_BASE + 0x6f60

  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  li t1, 0x5a5a5a5a
  vmv.v.x v8, t1
  vmv.v.x v9, t1
  vmv.v.x v10, t1
  vmv.v.x v11, t1
  vmv.v.x v12, t1

  # ERROR ON THE FIRST BEAT
  li s0, BAD_BEAT
  vle32.v v8, (s0)

  # ERROR ON THE SECOND BEAT
  li s0, BAD_BEAT - 32
  vle32.v v9, (s0)

  # CHAINED CONSUMER OF A FAILING LOAD
  li s0, BAD_BEAT
  vle32.v v11, (s0)
  vadd.vv v12, v11, v11
  vse32.v v12, (s0)

  # CLEAN LOAD OF THE NEXT BEATS
  li s0, BAD_BEAT + 32
  vle32.v v13, (s0)
  PV_PASS

PV_EPILOGUE
