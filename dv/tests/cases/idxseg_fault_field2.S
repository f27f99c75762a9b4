.include "pv_env.inc"
PV_PROLOGUE 0x4a7484aa5cb0a9dc

  # vl is 8 in both builds.
  li t1, 0x0badcafe
  li a1, 8
  vsetvli a2, a1, e32, m1, tu, mu
  .irp reg, 4, 5, 6, 7, 8, 9
  vmv.v.x v\reg, t1
  .endr
  la a0, segment_offsets
  vle32.v v16, (a0)

  # FIELD 2 OF SEGMENT 5 ON AN UNMAPPED PAGE
  # Offset 5 puts segment 5 eight bytes below the page, so fields 0 and 1
  # are written with the trap and no field of segments 6 and 7 is. The
  # handler maps the page and the load restarts at segment 5.
  PV_UNMAP DATA_BASE + 0x3000
  li s0, DATA_BASE + 0x2000
  vluxseg3ei32.v v4, (s0), v16
  vadd.vv v10, v4, v6

  # FIELD 2 OF SEGMENT 5 PAST THE END OF RAM
  # The trap is skipped, so segment 5 keeps fields 0 and 1 only.
  li s1, NOMEM_BASE - 0x1000
  vluxseg3ei32.v v7, (s1), v16
  vadd.vv v11, v7, v9
  li s2, DATA_BASE + 0x10000
  vse32.v v10, (s2)
  addi s2, s2, 32
  vse32.v v11, (s2)
  PV_PASS

  .data
  .align 3
segment_offsets:
  .word 0x040, 0x200, 0x0c0, 0x800, 0x400, 0xff8, 0x100, 0x600

PV_EPILOGUE
