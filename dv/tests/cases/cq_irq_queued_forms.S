.include "pv_env.inc"
.include "pv_window.inc"

PV_PROLOGUE 0xbb67ae853c6ef372

  csrr s11, vlenb
  addi s11, s11, -64
  li s5, DATA_BASE + 0x1c000

  # SOURCES
  li t0, DATA_BASE
  li t1, DATA_BASE + 0x1000
  vsetvli a2, zero, e8, m8, ta, ma
  vle8.v v16, (t0)
  vle8.v v24, (t1)
  li a1, 64
  vsetvli a2, a1, e32, m4, ta, ma
  li t0, DATA_BASE + 0x2000
  vle32.v v4, (t0)

  # FIRST PAGES IN THE TLB
  # Each access below finds its first page in the TLB for its own access
  # type, and its second page misses, so a stop at the page boundary need
  # not wait for that miss.
  li a1, 4
  vsetvli a2, a1, e32, m1, ta, ma
  li t0, DATA_BASE + 0x4000
  vse32.v v4, (t0)
  li t0, DATA_BASE + 0x8800
  vse32.v v4, (t0)
  li t0, DATA_BASE + 0xc000
  vse32.v v4, (t0)
  li t0, DATA_BASE + 0x10000
  vle32.v v2, (t0)
  csrr t0, vstart

  # QUEUED UNIT-STRIDE STORE
  # Elements 0 to 31 lie on the first page and 32 to 63 on the second in
  # PV-A. A stop taken while the second page's translation is outstanding
  # leaves vstart at 32 or below.
  FP_WINDOW
  li s2, DATA_BASE + 0x5000 - 128
  li a1, 64
  vsetvli a2, a1, e32, m4, ta, ma
queued_unit_store:
  vse32.v v4, (s2)
  READ_BACK s2, 128
  addi s3, s2, 128
  READ_BACK s3, 128

  # QUEUED STRIDED STORE
  # A stride of 512 bytes puts elements 0 to 7 on the first page and 8 to
  # 15 on the second. Each CSR read retires the accesses above, so that the
  # MMU requests after the next access's accept are its own.
  csrr t0, vstart
  FP_WINDOW
  li s2, DATA_BASE + 0x8000
  li t1, 512
  li a1, 16
  vsetvli a2, a1, e32, m2, ta, ma
queued_strided_store:
  vsse32.v v4, (s2), t1
  vlse32.v v2, (s2), t1
  vse32.v v2, (s5)
  addi s5, s5, 128

  # QUEUED INDEXED STORE
  # Indices of 64 bytes apart put elements 0 to 9 on the first page and 10
  # to 15 on the second.
  li a1, 16
  vsetvli a2, a1, e32, m2, ta, ma
  vid.v v12
  vsll.vi v12, v12, 6
  csrr t0, vstart
  FP_WINDOW
  li s2, DATA_BASE + 0xd000 - 640
  li a1, 16
  vsetvli a2, a1, e32, m2, ta, ma
queued_indexed_store:
  vsoxei32.v v4, (s2), v12
  vloxei32.v v2, (s2), v12
  vse32.v v2, (s5)
  addi s5, s5, 128

  # QUEUED SEGMENT LOAD
  # Segments of 16 bytes put segments 0 to 7 on the first page and 8 to 15
  # on the second, so the page boundary is a segment boundary and ends a
  # read burst.
  csrr t0, vstart
  FP_WINDOW
  li s2, DATA_BASE + 0x11000 - 128
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
queued_seg_load:
  vlseg4e32.v v8, (s2)
  vadd.vv v2, v8, v11
  vse32.v v8, (s5)
  addi t0, s5, 64
  vse32.v v9, (t0)
  addi t0, s5, 128
  vse32.v v10, (t0)
  addi t0, s5, 192
  vse32.v v11, (t0)
  addi t0, s5, 256
  vse32.v v2, (t0)
  PV_PASS

PV_EPILOGUE
