.include "pv_env.inc"

# Run with +vector_on=1. The hart leaves reset with vector instructions
# enabled and the first load is offered right behind the reset probe, so
# nothing here may wait for the unit to go quiet before it.
  .section .text.init
  .globl _start
_start:
  li a1, 16
  la a0, first_data
  vsetvli zero, a1, e32, m2, tu, mu
  vle32.v v2, (a0)
  vadd.vi v4, v2, 3
  li a3, DATA_BASE
  vse32.v v4, (a3)
  vle16.v v6, (a3)
  la t0, pv_trap
  csrw mtvec, t0
  la t0, pv_save
  csrw mscratch, t0
  PV_PASS

  .section .rodata
  .align 3
first_data:
  .word 0x00000001, 0x80000002, 0x7fffffff, 0xfffffffe
  .word 0x12345678, 0x9abcdef0, 0x0f0f0f0f, 0xf0f0f0f0
  .word 0x00000010, 0x00000020, 0x00000040, 0x00000080
  .word 0x01000000, 0x02000000, 0x04000000, 0x08000000

PV_EPILOGUE
