.include "pv_env.inc"
.include "pv_window.inc"

PV_PROLOGUE 0x7d3c91e4a8b2f605

  csrr s11, vlenb
  addi s11, s11, -64
  li s5, DATA_BASE + 0x1c000

  # SOURCES
  li t0, DATA_BASE
  li t1, DATA_BASE + 0x1000
  vsetvli a2, zero, e8, m8, ta, ma
  vle8.v v16, (t0)
  vle8.v v24, (t1)
  li a1, 8
  vsetvli a2, a1, e32, m1, tu, mu
  li t0, DATA_BASE + 0x2000
  .irp reg, 2, 3, 4, 5, 6, 7, 8, 9
  vle32.v v\reg, (t0)
  addi t0, t0, 32
  .endr
  csrr t0, vstart

  # THREE FIELDS, FIELD 1 OF SEGMENT 4 PAST THE END OF RAM
  # The fault cannot be repaired, so the handler skips the store and memory
  # keeps segments 0 to 3 and field 0 of segment 4 only.
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e32, m1, ta, ma
  li s2, NOMEM_BASE - 12 * 4 - 4
  vsseg3e32.v v2, (s2)
  READ_BACK s2, 52

  # EIGHT FIELDS OF BYTES, FIELD 6 OF SEGMENT 2
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e8, m1, ta, ma
  li s2, NOMEM_BASE - 8 * 2 - 6
  vsseg8e8.v v2, (s2)
  READ_BACK s2, 22

  # SIX FIELDS OF HALFWORDS, FIELD 4 OF SEGMENT 3
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e16, m1, ta, ma
  li s2, NOMEM_BASE - 12 * 3 - 8
  vsseg6e16.v v2, (s2)
  READ_BACK s2, 44

  # MASKED, FIVE FIELDS, FIELD 3 OF SEGMENT 5
  # Segments 2 and 4 are inactive and keep their old bytes. A masked store
  # starts its addresses only from its slot.
  li t0, 0xeb
  vsetvli a2, zero, e8, m1, ta, ma
  vmv.s.x v0, t0
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e8, m1, ta, ma
  li s2, NOMEM_BASE - 5 * 5 - 3
  vsseg5e8.v v2, (s2), v0.t
  READ_BACK s2, 28

  # TWO FIELDS, FIELD 1 OF SEGMENT 3 ON AN UNMAPPED PAGE
  # The handler maps the page and the store restarts from segment 3.
  PV_UNMAP DATA_BASE + 0xa000
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e32, m1, ta, ma
  li s2, DATA_BASE + 0xa000 - 8 * 3 - 4
  vsseg2e32.v v2, (s2)
  READ_BACK s2, 64

  # STRIDED, FOUR FIELDS, FIELD 2 OF SEGMENT 3 ON AN UNMAPPED PAGE
  # With a 4 KiB stride every segment has fields 0 and 1 at the end of one
  # page and fields 2 and 3 at the start of the next. The shootdown of
  # PV_UNMAP empties the TLB, so the pages of segments 4 to 7 are translated
  # during run-ahead while the miss of segment 3 is answered.
  PV_UNMAP DATA_BASE + 0x14000
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e16, m1, ta, ma
  li s2, DATA_BASE + 0x10ffc
  li s3, 4096
  vssseg4e16.v v2, (s2), s3
  vlsseg4e16.v v10, (s2), s3
  vsseg4e16.v v10, (s5)
  # The first scalar read must hit a mapped page. The hart takes a scalar
  # page fault as soon as it reaches the access, and its trap entry turns
  # translation off in the testbench's MMU and model while the store is
  # still outstanding, which would hide the store's own fault.
  fence
  lw t2, 0(s2)
  li t0, DATA_BASE + 0x14000
  lw t3, 0(t0)
  sw t2, 64(s5)
  sw t3, 68(s5)
  addi s5, s5, 160
  PV_PASS

PV_EPILOGUE
