.include "pv_env.inc"
.include "pv_window.inc"

PV_PROLOGUE 0x6a09e667bb67ae85

  csrr s11, vlenb
  addi s11, s11, -64
  li s5, DATA_BASE + 0x1c000
  li s2, DATA_BASE + 0x5000 - 32
  li s3, DATA_BASE + 0x9000 - 16 * 5
  li s4, DATA_BASE + 0xd000 - 16 * 7 - 8
  li s6, DATA_BASE + 0x11000 - 34
  li s7, DATA_BASE + 0x15000 - 16 * 5

  # SOURCES, AND THE FIRST PAGE OF EACH ACCESS IN THE TLB
  # Store pages are written once, because a page that the TLB holds for
  # reads only still misses for a store.
  sfence.vma
  li t0, DATA_BASE
  li t1, DATA_BASE + 0x1000
  vsetvli a2, zero, e8, m8, ta, ma
  vle8.v v16, (t0)
  vle8.v v24, (t1)
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
  li t0, DATA_BASE + 0x2000
  .irp reg, 2, 3, 4, 5
  vle32.v v\reg, (t0)
  addi t0, t0, 64
  .endr
  vid.v v6
  vsll.vi v6, v6, 4
  li t0, DATA_BASE + 0xc000
  vle32.v v7, (t0)
  .irp page, 0x4000, 0x8000, 0x10000, 0x14000
  li t0, DATA_BASE + \page + 0x800
  vse32.v v7, (t0)
  .endr
  csrr t0, vstart

  # QUEUED UNIT-STRIDE STORE
  # Elements 0 to 7 lie on a page in the TLB and elements 8 to 15 on the
  # next page, which misses.
  FP_WINDOW
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
queued_unit_store:
  vse32.v v2, (s2)
  csrr t0, vstart
  READ_BACK s2, 64

  # QUEUED STRIDED STORE
  # Elements 0 to 4 lie on a page in the TLB and elements 5 to 15 on the
  # next page, which misses.
  FP_WINDOW
  li a1, 16
  li t1, 16
  vsetvli a2, a1, e32, m1, ta, ma
queued_stride_store:
  vsse32.v v3, (s3), t1
  csrr t0, vstart
  READ_BACK s3, 244

  # QUEUED INDEXED STORE
  # Elements 0 to 4 lie on a page in the TLB and elements 5 to 15 on the
  # next page, which misses. An indexed store starts only in its slot.
  FP_WINDOW
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
queued_index_store:
  vsuxei32.v v4, (s7), v6
  csrr t0, vstart
  READ_BACK s7, 244

  # QUEUED SEGMENT LOAD
  # Segments 0 to 6 and fields 0 and 1 of segment 7 lie on a page in the
  # TLB, and fields 2 and 3 of segment 7 on the next page, which misses. A
  # stop is taken at a segment boundary, so segment 7 is never written in
  # part.
  FP_WINDOW
  li a1, 16
  vsetvli a2, a1, e32, m1, tu, mu
queued_seg_load:
  vlseg4e32.v v8, (s4)
  vadd.vv v12, v8, v11
  vse32.v v12, (s5)
  addi s5, s5, 64
  vse32.v v9, (s5)
  addi s5, s5, 64
  vse32.v v10, (s5)
  addi s5, s5, 64

  # QUEUED UNIT-STRIDE STORE STARTING MID-ELEMENT ACROSS THE PAGE
  # Element 8 straddles the page boundary, so a stop there falls at element
  # 8 or later.
  FP_WINDOW
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
queued_split_store:
  vse32.v v5, (s6)
  csrr t0, vstart
  READ_BACK s6, 64
  PV_PASS

PV_EPILOGUE
