.include "pv_env.inc"
.include "pv_window.inc"

PV_PROLOGUE 0x3a91f0c25e7d4b16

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

  # FIELD 2 OF SEGMENT 3 STRADDLES INTO AN UNMAPPED 4 KIB PAGE
  # The field starts 2 bytes below the page, so none of its bytes is
  # written with the trap. The handler maps the page and the store restarts
  # from segment 3.
  PV_UNMAP DATA_BASE + 0x6000
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e32, m1, ta, ma
  li s2, DATA_BASE + 0x6000 - 16 * 3 - 8 - 2
  vsseg4e32.v v2, (s2)
  READ_BACK s2, 128

  # STRIDED, FIELD 1 OF SEGMENT 2 STRADDLES
  # Every segment straddles a page at its field 1, and the 4 KiB stride
  # puts the upper halves of segments 3 to 7 on pages that run-ahead
  # translates while the miss of segment 2 is answered.
  PV_UNMAP DATA_BASE + 0xc000
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e16, m1, ta, ma
  li s2, DATA_BASE + 0xc000 - 2 * 4096 - 3
  li s3, 4096
  vssseg3e16.v v2, (s2), s3
  vlsseg3e16.v v10, (s2), s3
  vsseg3e16.v v10, (s5)
  fence
  li t0, DATA_BASE + 0xc000
  lw t2, -4(t0)
  sw t2, 64(s5)
  addi s5, s5, 160

  # ALIASES AT THE ENDS OF LARGE PAGES
  # A 2 MiB leaf at 0x8020_0000 and another at 0xbfe0_0000 reach the top of
  # RAM, which is the top of the data region. Above the first nothing is
  # mapped, and above the second a read-only 1 GiB leaf starts at
  # 0xc000_0000. Faults there lie outside RAM, so the handler skips the
  # store, and memory keeps only what the trap committed. In PV-E these
  # addresses are outside every range, and the stores fault at segment 0.
  la t0, pt_l1
  li t1, (RAM_BASE >> 12) << 10 | PTE_LEAF
  sd t1, 8(t0)
  li t2, 511 * 8
  add t2, t0, t2
  sd t1, 0(t2)
  la t0, pt_root
  li t1, (RAM_BASE >> 12) << 10 | (PTE_LEAF & ~0x4)
  sd t1, 24(t0)
  sfence.vma

  # FIELD 1 OF SEGMENT 5 STRADDLES THE END OF A 2 MIB PAGE
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e32, m1, ta, ma
  li s2, 0x80400000 - 16 * 5 - 4 - 2
  vsseg4e32.v v2, (s2)
  READ_BACK s2, 86

  # FIELD 2 OF SEGMENT 6 STRADDLES INTO A READ-ONLY 1 GIB PAGE
  # The load reads on into the 1 GiB page, which shows the start of RAM.
  FP_WINDOW
  li a1, 8
  vsetvli a2, a1, e32, m1, ta, ma
  li s2, 0xc0000000 - 12 * 6 - 8 - 1
  vsseg3e32.v v2, (s2)
  READ_BACK s2, 96

  # EIGHT FIELDS OF WORDS AT THE 1 GIB BOUNDARY
  # Field 5 of segment 1 starts 3 bytes below the boundary.
  FP_WINDOW
  li a1, 4
  vsetvli a2, a1, e32, m1, ta, ma
  li s2, 0xc0000000 - 32 - 20 - 3
  vsseg8e32.v v2, (s2)
  READ_BACK s2, 64
  PV_PASS

PV_EPILOGUE
