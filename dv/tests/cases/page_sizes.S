.include "pv_env.inc"
PV_PROLOGUE 0x5bd1e9955bd1e995

  # ALIASES OF RAM
  # A 1 GiB leaf in the root table at 0x1_0000_0000 and a 2 MiB leaf at
  # 0x8040_0000, both onto RAM_BASE, so the data region is reached through
  # every page size.
  la t0, pt_root
  li t1, (RAM_BASE >> 12) << 10 | PTE_LEAF
  sd t1, 32(t0)
  la t0, pt_l1
  sd t1, 16(t0)
  sfence.vma

  li s0, 0x100000000 + (DATA_BASE - RAM_BASE)
  li s1, 0x80400000 + (DATA_BASE - RAM_BASE)
  li s2, DATA_BASE

  # LOADS THROUGH EACH SIZE
  li a1, 64
  vsetvli a2, a1, e32, m4, ta, ma
  vle32.v v4, (s0)
  vle32.v v8, (s1)
  vle32.v v12, (s2)
  vadd.vv v16, v4, v8

  # STORE THROUGH ONE SIZE, READ BACK THROUGH THE OTHERS
  # The store lands in another 4 KiB page of the same 1 GiB entry.
  li t0, 0x3000
  add t1, s0, t0
  vse32.v v16, (t1)
  add t2, s1, t0
  vle32.v v20, (t2)
  add t3, s2, t0
  vle32.v v24, (t3)

  # STRIDED ACROSS 4 KIB BOUNDARIES OF THE LARGE PAGES
  li t4, 4100
  vlse32.v v28, (s0), t4
  li a1, 16
  vsetvli a2, a1, e64, m2, ta, ma
  addi t5, s1, 0x7fc
  vsse64.v v16, (t5), t4
  vlse64.v v2, (t5), t4
  PV_PASS

PV_EPILOGUE
