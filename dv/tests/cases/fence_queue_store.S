.include "pv_env.inc"
PV_PROLOGUE 0x3c6ef372fe94f82b

# Each round fills the window with eight long divides, then stores one
# group that a fence raised by the testbench names
# (+fence_at_insn=fenced_store). The store commits and retires in the
# dispatch queue behind the divides, and the load behind the add faults
# there, so its trap is taken while the store still waits for a slot. In
# PV-A the load's page is unmapped and the handler maps it again, so the
# load restarts. In PV-E the load lies just past the TCM window and outside
# every region, and the handler skips it.

.equ ROUNDS,       4
.equ STORE_AREA,   DATA_BASE + 0x6000
.equ FAULT_PAGES,  DATA_BASE + 0x18000

  csrr s11, vlenb
  addi s11, s11, -64               # zero on PV-A

  li s0, STORE_AREA
  li s1, FAULT_PAGES
  beqz s11, 1f
  li s1, TCM_BASE + TCM_BYTES
1:
  li s2, 0x1f2e3d4c
  li s3, 0x00000007
  li s5, -1
  li s4, ROUNDS

round:
  bnez s11, 2f
  mv t0, s1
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
  vdivu.vv v30, v8, v10
fenced_store:
  vse32.v v2, (s0)
young_add:
  vadd.vv v4, v2, v10
faulting_load:
  vle32.v v12, (s1)
  lw t1, 4(s0)
  bne t1, s2, 4f

  addi s0, s0, 0x80
  addi s2, s2, 0x135
  addi s3, s3, 2
  bnez s11, 3f
  li t0, 0x1000
  add s1, s1, t0
3:
  addi s4, s4, -1
  bnez s4, round

  # One trap a round, whether the load restarts or is skipped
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
