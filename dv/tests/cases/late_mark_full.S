.include "pv_env.inc"
PV_PROLOGUE 0x2545f4914f6cdd1d

  # ALIAS BELOW AN EMPTY MEGAPAGE
  # A 2 MiB leaf at 0x8040_0000 onto RAM_BASE. The 2 MiB above it have no
  # entry and lie outside RAM, so the handler logs a page fault there and
  # skips the load instead of mapping the page.
  la t0, pt_l1
  li t1, (RAM_BASE >> 12) << 10 | PTE_LEAF
  sd t1, 16(t0)
  sfence.vma

  li s0, DATA_BASE
  li s1, DATA_BASE + 0x1000
  li s2, 0x80600000 - 16
  li s3, DATA_BASE + 0x2000

  # DIVIDE SOURCES
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  vle32.v v16, (s0)
  vle32.v v24, (s1)

  # LONG DIVIDE AT THE WINDOW HEAD
  vfdiv.vv v16, v16, v24

  # FOUR LOADS TRAPPING AT ELEMENT 4
  li a1, 16
  vsetvli a2, a1, e32, m1, ta, ma
  vle32.v v1, (s2)
  vle32.v v2, (s2)
  vle32.v v3, (s2)
  vle32.v v4, (s2)

  # READ ERROR ON THE SECOND BEAT
  # The list makes the beat at DATA_BASE + 0x2020 answer with an error, so
  # this load traps with cause 5 at element 8.
late_fifth:
  vle32.v v5, (s3)
  vadd.vv v6, v5, v1
  PV_PASS

PV_EPILOGUE
