.include "pv_env.inc"
.include "pv_window.inc"

PV_PROLOGUE 0x6a09e667bb67ae85

  csrr s11, vlenb
  addi s11, s11, -64
  li s4, 0x0badcafe
  li s5, DATA_BASE + 0x1c000
  la s6, pv_dump + DUMP_CSR

  # SOURCES
  li t0, DATA_BASE
  li t1, DATA_BASE + 0x1000
  vsetvli a2, zero, e8, m8, ta, ma
  vle8.v v16, (t0)
  vle8.v v24, (t1)
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
  .irp reg, 4, 8, 12
  vmv.v.x v\reg, s4
  .endr
  csrr t0, vstart

  # LOAD TRIMMED IN THE QUEUE, THEN RESTARTED
  # Element 16 is the first on an unmapped page (PV-A) or in the beat that
  # the PV-E lines make answer with a read error. The load traps in the
  # dispatch queue behind the FP work and writes elements 0 to 15 only when
  # it takes its slot. The handler reads vstart, which waits for those
  # writes, and then restarts the load from element 16 (page fault) or
  # skips it. The add at after_restart runs only after the handler, because
  # the hart takes the other branch until the trap is logged. The trap
  # count is read before the FP work, because a scalar load waits for the
  # vector instructions in flight. The lists
  # force the interrupt at the first write to the destination range of
  # trimmed_load or of after_restart, which holds v8.
  PV_UNMAP DATA_BASE + 0x5000
  li s2, DATA_BASE + 0x5000 - 64
  ld s7, 48(s6)
  FP_WINDOW
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
trimmed_load:
  vle32.v v8, (s2)
  ld t1, 48(s6)
  beq t1, s7, 1f
after_restart:
  vadd.vv v4, v12, v12
1:
  vadd.vv v12, v8, v4
  vse32.v v12, (s5)
  addi s5, s5, 128
  vse32.v v8, (s5)
  addi s5, s5, 128

  # SEGMENT LOAD TRIMMED IN THE QUEUE, THEN RESTARTED
  # Field 2 of segment 5 is the first on an unmapped page, so the trapped
  # load writes segments 0 to 4 and fields 0 and 1 of segment 5 from its
  # slot, and the restart begins at segment 5.
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  vmv.v.x v2, s4
  vmv.v.x v3, s4
  vmv.v.x v4, s4
  vmv.v.x v5, s4
  vmv.v.x v6, s4
  PV_UNMAP DATA_BASE + 0x7000
  li s3, DATA_BASE + 0x7000 - 12 * 5 - 8
  ld s7, 48(s6)
  FP_WINDOW
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
trimmed_seg_load:
  vlseg3e32.v v4, (s3)
  ld t1, 48(s6)
  beq t1, s7, 2f
after_restart_seg:
  vadd.vv v2, v3, v3
2:
  vadd.vv v7, v4, v5
  vadd.vv v7, v7, v6
  vse32.v v7, (s5)
  addi s5, s5, 64
  vse32.v v2, (s5)
  PV_PASS

PV_EPILOGUE
