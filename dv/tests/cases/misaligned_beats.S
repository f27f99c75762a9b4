.include "pv_env.inc"
PV_PROLOGUE 0x6a09e667f3bcc909

  # With +seed=1 and +bad_beats=1 the harness answers SLVERR for the beat at
  # DATA_BASE + 0x6f60 only, so this address and the seed must change together.
  .equ BAD_BEAT, DATA_BASE + 0x6f60

  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  li t1, 0x5a5a5a5a
  vmv.v.x v10, t1
  la t2, element_index
  vle32.v v1, (t2)

  # ELEMENT 0 STRADDLES INTO THE BAD BEAT
  li s0, BAD_BEAT - 2
  vle32.v v10, (s0)

  # ELEMENT 7 STRADDLES INTO THE BAD BEAT
  li s0, BAD_BEAT - 30
  vle32.v v11, (s0)

  # MISALIGNED STORE UNDER A LOAD
  li s0, DATA_BASE + 0x1102
  vle32.v v4, (s0)
  addi s1, s0, 20
  vse32.v v1, (s1)
  vle32.v v5, (s0)

  # ONE BYTE OF OVERLAP
  li s0, DATA_BASE + 0x1200
  vse32.v v1, (s0)
  li s1, DATA_BASE + 0x1200 + 63
  vle32.v v3, (s1)

  # STRIDED, EVERY ELEMENT IN ITS OWN BEAT
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  la t2, element_index
  vle32.v v16, (t2)
  li s0, DATA_BASE + 0x8006
  li s1, 64
  vsse32.v v16, (s0), s1
  vle32.v v24, (s0)
  PV_PASS

PV_EPILOGUE

  .data
  .align 6
element_index:
  .set index, 0
  .rept 128
  .word index
  .set index, index + 1
  .endr
