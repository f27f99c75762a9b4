.include "pv_env.inc"
.include "pv_window.inc"

PV_PROLOGUE 0x3c6ef372a54ff53a

  csrr s11, vlenb
  addi s11, s11, -64
  li s5, DATA_BASE + 0x1c000
  li s2, DATA_BASE + 0x5000 - 64
  li s3, DATA_BASE + 0x9000 - 64 * 5 - 8

  # SOURCES, AND THE FIRST PAGE OF EACH LOAD IN THE TLB
  sfence.vma
  li t0, DATA_BASE
  li t1, DATA_BASE + 0x1000
  vsetvli a2, zero, e8, m8, ta, ma
  vle8.v v16, (t0)
  vle8.v v24, (t1)
  li a1, 4
  vsetvli a2, a1, e32, m1, ta, ma
  li t0, DATA_BASE + 0x4800
  vle32.v v2, (t0)
  li t0, DATA_BASE + 0x8800
  vle32.v v2, (t0)
  csrr t0, vstart

  # QUEUED UNIT-STRIDE SEGMENT LOAD
  # Segments of 12 bytes put segments 0 to 4 and field 0 of segment 5 on a
  # page in the TLB, and fields 1 and 2 of segment 5 on the next page, which
  # misses. Field 0 of segment 5 ends the first full group of the access, so
  # write-back passes it on whole, and the stop must still leave v8 element
  # 5 as it was.
  vsetvli a2, zero, e32, m1, ta, ma
  vmv.v.i v8, -1
  vmv.v.i v9, -2
  vmv.v.i v10, -3
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e32, m1, tu, mu
queued_seg_cut_load:
  vlseg3e32.v v8, (s2)
  vadd.vv v12, v8, v10
  vse32.v v12, (s5)
  addi s5, s5, 64
  vse32.v v9, (s5)
  addi s5, s5, 64

  # QUEUED STRIDED SEGMENT LOAD
  # Segments 64 bytes apart put segments 0 to 4 and fields 0 and 1 of
  # segment 5 on a page in the TLB, and fields 2 and 3 of segment 5 and the
  # later segments on the next page, which misses.
  csrr t0, vstart
  vsetvli a2, zero, e32, m1, ta, ma
  vmv.v.i v8, -1
  vmv.v.i v9, -2
  vmv.v.i v10, -3
  vmv.v.i v11, -4
  FP_WINDOW
  li a1, 8
  li t1, 64
  vsetvli a2, a1, e32, m1, tu, mu
queued_seg_cut_strided:
  vlsseg4e32.v v8, (s3), t1
  vadd.vv v12, v9, v11
  vse32.v v12, (s5)
  addi s5, s5, 64
  vse32.v v8, (s5)
  addi s5, s5, 64
  vse32.v v10, (s5)
  PV_PASS

PV_EPILOGUE
