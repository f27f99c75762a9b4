.include "pv_env.inc"
PV_PROLOGUE 0x510e527fade682d1

# A fence raised by the testbench names the last of eight divides that fill
# the window (+fence_at_insn=fenced_div_trap or fenced_div_queue). In the
# first half of a round an add and a store follow the divide, and the store
# faults at element 2 while it waits in the dispatch queue, so it keeps the
# store address entries of elements 0 and 1 until it has its slot after the
# trap response. In PV-A the store's second page is unmapped and the handler
# maps it again, so the store restarts at element 2. In PV-E the store runs
# past the TCM window and outside every region, and the handler skips it. In
# the second half ten adds and a store follow the divide. The adds take the
# slots of the divides and the one that the response register frees, and
# the store commits in the dispatch queue behind them. The core holds the
# responses of the adds, so neither store can send its writes before the
# ack.

.equ ROUNDS,       4
.equ STORE_AREA,   DATA_BASE + 0x7000
.equ FAULT_PAGES,  DATA_BASE + 0x19000

  csrr s11, vlenb
  addi s11, s11, -64               # zero on PV-A

  li s0, STORE_AREA
  li s1, FAULT_PAGES - 8
  beqz s11, 1f
  li s1, TCM_BASE + TCM_BYTES - 8
1:
  li s2, 0x2b3c4d5e
  li s3, 0x00000005
  li s5, -1
  li s4, ROUNDS

round:
  bnez s11, 2f
  addi t0, s1, 8
  call pv_unmap
2:
  vsetvli x5, x0, e32, m2, ta, ma
  vmv.v.x v2, s2
  vmv.v.x v8, s5
  vmv.v.x v10, s3
  csrr t0, vl
  vdivu.vv v16, v8, v10
  vdivu.vv v18, v8, v10
  vdivu.vv v20, v8, v10
  vdivu.vv v22, v8, v10
  vdivu.vv v24, v8, v10
  vdivu.vv v26, v8, v10
  vdivu.vv v28, v8, v10
fenced_div_trap:
  vdivu.vv v30, v8, v10
  vadd.vv v4, v2, v10
trapping_store:
  vse32.v v2, (s1)
  lw t1, 0(s1)
  bne t1, s2, 4f
  lw t1, 4(s1)
  bne t1, s2, 4f

  csrr t0, vl
  vdivu.vv v16, v8, v10
  vdivu.vv v18, v8, v10
  vdivu.vv v20, v8, v10
  vdivu.vv v22, v8, v10
  vdivu.vv v24, v8, v10
  vdivu.vv v26, v8, v10
  vdivu.vv v28, v8, v10
fenced_div_queue:
  vdivu.vv v30, v8, v10
  vadd.vv v4, v2, v10
  vadd.vv v6, v2, v10
  vadd.vv v12, v2, v10
  vadd.vv v14, v2, v10
  vadd.vv v4, v2, v8
  vadd.vv v6, v2, v8
  vadd.vv v12, v2, v8
  vadd.vv v14, v2, v8
  vadd.vv v4, v8, v10
  vadd.vv v6, v8, v10
queued_store:
  vse32.v v2, (s0)
  lw t1, 4(s0)
  bne t1, s2, 4f

  addi s0, s0, 0x80
  addi s2, s2, 0x246
  addi s3, s3, 2
  bnez s11, 3f
  li t0, 0x1000
  add s1, s1, t0
3:
  addi s4, s4, -1
  bnez s4, round

  # One trap a round, whether the store restarts or is skipped
  la t0, pv_dump + DUMP_CSR
  ld t1, 48(t0)
  li t2, ROUNDS
  bne t1, t2, 5f
  PV_PASS
4:
  PV_FAIL 1
5:
  PV_FAIL 2

PV_EPILOGUE
