.include "pv_env.inc"

.equ WINDOW_END,   0x80200000
.equ REGION_RW,    0x80200000
.equ REGION_RO,    0x80210000
.equ REGION_GAP,   0x80211000
.equ REGION_WO,    0x80212000
.equ REGION_OFF,   0x80214000
.equ ABOVE_4G,     0x180000000
.equ RGN_READ,     1
.equ RGN_WRITE,    2
.equ RGN_ENABLE,   4
.equ CAUSE_LOAD,   5
.equ CAUSE_STORE,  7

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

PV_PROLOGUE 0x5bd1e995c6a4a793

  li s0, 32

  # LOAD LEAVES THE WINDOW AT ELEMENT 5
  li a0, WINDOW_END - 4 * 5
  vsetvli a2, s0, e32, m4, tu, mu
  vle32.v v4, (a0)
  EXPECT_TRAP 0, CAUSE_LOAD, WINDOW_END, 5, 1

  # STORE LEAVES THE WINDOW AT ELEMENT 3
  li a0, WINDOW_END - 2 * 3
  vsetvli a2, s0, e16, m2, tu, mu
  vse16.v v8, (a0)
  EXPECT_TRAP 1, CAUSE_STORE, WINDOW_END, 3, 2

  # STRIDED LOAD LEAVES THE WINDOW AT ELEMENT 16
  li a0, WINDOW_END - 0x1000
  li a1, 0x100
  vsetvli a2, s0, e32, m4, tu, mu
  vlse32.v v12, (a0), a1
  EXPECT_TRAP 2, CAUSE_LOAD, WINDOW_END, 16, 3

  # ELEMENT 6 STRADDLES THE WINDOW END
  li a0, WINDOW_END - 4 * 6 - 1
  vsetvli a2, s0, e32, m4, tu, mu
  vse32.v v16, (a0)
  EXPECT_TRAP 3, CAUSE_STORE, WINDOW_END - 1, 6, 4

  # ADDRESS ABOVE 4 GIB
  li a0, ABOVE_4G
  vsetvli a2, s0, e8, m1, tu, mu
  vle8.v v20, (a0)
  EXPECT_TRAP 4, CAUSE_LOAD, ABOVE_4G, 0, 5

  # REGIONS
  # Only bits 31 to 12 of a base and 32 to 12 of a limit are kept.
  li t1, -1
  csrw 0x8D0, t1
  csrr t2, 0x8D0
  li t3, 0xFFFFF000
  bne t2, t3, 9f
  csrw 0x8D1, t1
  csrr t2, 0x8D1
  li t3, 0x1FFFFF007
  bne t2, t3, 9f
  csrw 0x8D1, zero

  li t1, REGION_RW
  csrw 0x8D0, t1
  li t1, REGION_RO | RGN_ENABLE | RGN_READ | RGN_WRITE
  csrw 0x8D1, t1
  li t1, REGION_RO
  csrw 0x8D2, t1
  li t1, REGION_GAP | RGN_ENABLE | RGN_READ
  csrw 0x8D3, t1
  li t1, REGION_WO
  csrw 0x8D4, t1
  li t1, (REGION_WO + 0x1000) | RGN_ENABLE | RGN_WRITE
  csrw 0x8D5, t1
  li t1, REGION_OFF
  csrw 0x8D6, t1
  li t1, (REGION_OFF + 0x1000) | RGN_READ | RGN_WRITE
  csrw 0x8D7, t1
  csrr t2, 0x8D7
  bne t2, t1, 9f

  # WINDOW TO REGION, BOTH ALLOWED
  li a0, WINDOW_END - 4 * 6 - 1
  vsetvli a2, s0, e32, m4, tu, mu
  vse32.v v16, (a0)
  vle32.v v24, (a0)
  EXPECT_TRAPS 5, 6

  # STORE INTO THE READ-ONLY REGION AT ELEMENT 7
  li a0, REGION_RO - 2 * 7
  vsetvli a2, s0, e16, m2, tu, mu
  vle16.v v4, (a0)
  vse16.v v4, (a0)
  EXPECT_TRAP 5, CAUSE_STORE, REGION_RO, 7, 7

  # ELEMENT 4 STRADDLES THE READ-ONLY REGION
  li a0, REGION_RO - 4 * 4 - 1
  vsetvli a2, s0, e32, m4, tu, mu
  vse32.v v16, (a0)
  EXPECT_TRAP 6, CAUSE_STORE, REGION_RO - 1, 4, 8

  # LOAD INTO THE GAP AT ELEMENT 9
  li a0, REGION_GAP - 4 * 9
  vsetvli a2, s0, e32, m4, tu, mu
  vle32.v v8, (a0)
  EXPECT_TRAP 7, CAUSE_LOAD, REGION_GAP, 9, 9

  # ELEMENT 2 STRADDLES THE GAP
  li a0, REGION_GAP - 4 * 2 - 2
  vle32.v v8, (a0)
  EXPECT_TRAP 8, CAUSE_LOAD, REGION_GAP - 2, 2, 10

  # FAULTING ELEMENTS MASKED OFF
  li t1, 0x0f
  li t2, 1
  vsetvli a2, t2, e8, m1, tu, mu
  vmv.v.x v0, t1
  li a0, REGION_GAP - 4 * 4
  vsetvli a2, s0, e32, m4, tu, mu
  vle32.v v12, (a0), v0.t
  EXPECT_TRAPS 9, 11

  # LOAD FROM THE WRITE-ONLY REGION
  li a0, REGION_WO
  vsetvli a2, s0, e32, m1, tu, mu
  vse32.v v12, (a0)
  vle32.v v13, (a0)
  EXPECT_TRAP 9, CAUSE_LOAD, REGION_WO, 0, 12

  # STORE TO THE DISABLED REGION
  li a0, REGION_OFF
  vsetvli a2, s0, e8, m1, tu, mu
  vse8.v v13, (a0)
  EXPECT_TRAP 10, CAUSE_STORE, REGION_OFF, 0, 13

  # READ BACK
  li a0, DATA_BASE + 0x100
  li a1, REGION_RW
  vsetvli a2, s0, e32, m4, tu, mu
  vle32.v v20, (a1)
  vse32.v v20, (a0)
  PV_PASS
9:
  PV_FAIL 20

PV_EPILOGUE
