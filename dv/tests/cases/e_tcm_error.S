.include "pv_env.inc"

.equ CAUSE_LOAD,   5
.equ ERROR_BEAT,   DATA_BASE + 0x118

# Checks trap log entry \index against the cause, tval and vstart that the
# access rules give, and that no later trap was logged.
.macro EXPECT_TRAP index, cause, tval, vstart, code
  la t0, pv_dump + DUMP_CSR
  ld t1, 48(t0)
  li t2, \index + 1
  bne t1, t2, 1f
  la t0, pv_dump + DUMP_TRAPS + 32 * \index
  ld t1, 0(t0)
  li t2, \cause
  bne t1, t2, 1f
  ld t1, 16(t0)
  li t2, \tval
  bne t1, t2, 1f
  ld t1, 24(t0)
  li t2, \vstart
  beq t1, t2, 2f
1:
  PV_FAIL \code
2:
.endm

.macro EXPECT_TRAPS count, code
  la t0, pv_dump + DUMP_CSR
  ld t1, 48(t0)
  li t2, \count
  beq t1, t2, 1f
  PV_FAIL \code
1:
.endm

# Run with +bad_beat_at set to ERROR_BEAT.
PV_PROLOGUE 0x2545f4914f6cdd1d

  li s0, 32

  # FIRST ACTIVE ELEMENT IN THE BEAT IS 6
  li a0, DATA_BASE + 0x100
  vsetvli a2, s0, e32, m4, tu, mu
  vle32.v v4, (a0)
  EXPECT_TRAP 0, CAUSE_LOAD, ERROR_BEAT, 6, 1

  # ELEMENT 5 REACHES INTO THE BEAT
  li a0, DATA_BASE + 0x102
  vle32.v v8, (a0)
  EXPECT_TRAP 1, CAUSE_LOAD, ERROR_BEAT - 2, 5, 2

  # NEGATIVE STRIDE MEETS THE BEAT AT ELEMENT 5
  li a0, DATA_BASE + 0x140
  li a1, -8
  vlse32.v v12, (a0), a1
  EXPECT_TRAP 2, CAUSE_LOAD, ERROR_BEAT, 5, 3

  # ELEMENTS 6 AND 7 MASKED OFF
  li t1, 4
  li t2, -1
  vsetvli a2, t1, e8, m1, tu, mu
  vmv.v.x v0, t2
  li t1, 1
  li t2, 0x3f
  vsetvli a2, t1, e8, m1, tu, mu
  vmv.v.x v0, t2
  li a0, DATA_BASE + 0x100
  vsetvli a2, s0, e32, m4, tu, mu
  vle32.v v16, (a0), v0.t
  EXPECT_TRAPS 3, 4

  # BEATS AROUND THE ERROR STILL READ
  li a0, DATA_BASE + 0x120
  vle32.v v20, (a0)
  li a0, DATA_BASE + 0xf8
  vsetvli a2, s0, e8, m1, tu, mu
  vle8.v v24, (a0)
  EXPECT_TRAPS 3, 5

  li a0, DATA_BASE + 0x1000
  vsetvli a2, s0, e32, m4, tu, mu
  vse32.v v4, (a0)
  vse32.v v8, (a0)
  vse32.v v12, (a0)
  vse32.v v16, (a0)
  vse32.v v20, (a0)
  PV_PASS

PV_EPILOGUE
