.include "pv_env.inc"
.include "pv_window.inc"

PV_PROLOGUE 0x1f83d9ab5be0cd19

  csrr s11, vlenb
  addi s11, s11, -64
  li s5, DATA_BASE + 0x1c000
  li s2, DATA_BASE + 0x5000 - 16 * 7 - 8
  li s3, DATA_BASE + 0x9000 - 64

  # SOURCES, AND THE FIRST PAGE OF EACH ACCESS IN THE TLB
  # The store page is written once, because a page that the TLB holds for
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
  li t0, DATA_BASE + 0x4000
  vle32.v v6, (t0)
  li t1, DATA_BASE + 0x4800
  vse32.v v6, (t1)
  li t0, DATA_BASE + 0x8000
  vle32.v v7, (t0)
  csrr t0, vstart

  # QUEUED SEGMENT STORE
  # Segments 0 to 6 and fields 0 and 1 of segment 7 lie on a page in the
  # TLB, and fields 2 and 3 of segment 7 on the next page, which misses.
  # The list forces the interrupt at the accept of the store or once it has
  # sent that miss. A stop is taken at a segment boundary, before segment 7
  # or after it, so segment 7 is never written in part.
  FP_WINDOW
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
queued_seg_store:
  vsseg4e32.v v2, (s2)
  vle32.v v10, (s2)
  vadd.vv v11, v10, v2
  vse32.v v11, (s5)
  csrr t0, vstart
  li a1, 128
  vsetvli a2, a1, e8, m4, tu, mu
  vle8.v v12, (s2)
  addi t0, s5, 64
  vse8.v v12, (t0)
  addi s5, s5, 256

  # QUEUED FAULT-ONLY-FIRST LOAD
  # Elements 0 to 15 lie on a page in the TLB and elements 16 to 31 on the
  # next page, which misses. A stop leaves vl at 32. The CSR read first
  # retires the accesses above, so that the load is the oldest uncommitted
  # instruction at its accept.
  csrr t0, vstart
  FP_WINDOW
  li a1, 32
  vsetvli a2, a1, e32, m4, tu, mu
queued_fof:
  vle32ff.v v8, (s3)
  vadd.vv v12, v8, v8
  csrr t0, vl
  sd t0, 128(s5)
  vse32.v v8, (s5)
  addi s5, s5, 256
  vse32.v v12, (s5)
  PV_PASS

PV_EPILOGUE
