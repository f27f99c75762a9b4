.include "pv_env.inc"
PV_PROLOGUE 0x510e527fade682d1

  # 128 SINGLE-BEAT BURSTS
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  la t2, element_index
  vle32.v v8, (t2)
  li t1, 0x5100
  vadd.vx v8, v8, t1
  li s0, DATA_BASE + 0x4000
  li s1, 64
  vsse32.v v8, (s0), s1
  vlse32.v v16, (s0), s1

  # BASE OFF THE BEAT START
  li s0, DATA_BASE + 0x8014
  vsse32.v v16, (s0), s1
  vle32.v v24, (s0)

  # STRIDE 32 AT E64, ONE ELEMENT PER BEAT
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  li s0, DATA_BASE + 0xc000
  li s1, 32
  vsse64.v v8, (s0), s1
  vlse64.v v0, (s0), s1

  # SCALAR CHECK OF THE LAST ELEMENT
  li s0, DATA_BASE + 0x4000 + 127 * 64
  lw t0, 0(s0)
  li t1, 0x5100 + 127
  bne t0, t1, 1f
  PV_PASS
1:
  PV_FAIL 1

PV_EPILOGUE

  .data
  .align 6
element_index:
  .set index, 0
  .rept 128
  .word index
  .set index, index + 1
  .endr
