.include "pv_env.inc"
PV_PROLOGUE 0x78e3b1f0c2d4a659

  # vl is 8 in both builds.
  li t1, 0x0badcafe
  li a1, 8
  vsetvli a2, a1, e32, m1, tu, mu
  .irp reg, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  vmv.v.x v\reg, t1
  .endr

  # UNORDERED, TWO FIELDS, 8-BIT INDICES
  vsetvli a2, a1, e8, mf4, tu, mu
  la a0, segment_index8
  vle8.v v16, (a0)
  vsetvli a2, a1, e32, m1, tu, mu
  li s0, DATA_BASE + 0x1000
  vluxseg2ei8.v v1, (s0), v16
  li s1, DATA_BASE + 0xb000
  vsuxseg2ei8.v v1, (s1), v16

  # ORDERED, EIGHT FIELDS, 16-BIT INDICES
  vsetvli a2, a1, e16, mf2, tu, mu
  la a0, segment_index16
  vle16.v v20, (a0)
  vsetvli a2, a1, e8, m1, tu, mu
  vloxseg8ei16.v v24, (s0), v20
  li s1, DATA_BASE + 0xb800
  vsoxseg8ei16.v v24, (s1), v20

  # FIELD 2 OF SEGMENT 5 ON AN UNMAPPED PAGE
  # Index 5 puts segment 5 at the end of a page, so fields 0 and 1 are
  # written before the trap and the load restarts from segment 5.
  vsetvli a2, a1, e32, m1, tu, mu
  la a0, fault_index32
  vle32.v v18, (a0)
  PV_UNMAP DATA_BASE + 0x3000
  li s0, DATA_BASE + 0x2000
  vluxseg3ei32.v v4, (s0), v18
  PV_UNMAP DATA_BASE + 0xd000
  li s1, DATA_BASE + 0xc000
  vsoxseg3ei32.v v4, (s1), v18

  # FIELD 2 OF SEGMENT 5 PAST THE END OF RAM
  # The trap is skipped, so segment 5 keeps fields 0 and 1 only.
  li s0, NOMEM_BASE - 0x1000
  vloxseg3ei32.v v7, (s0), v18
  vsuxseg3ei32.v v1, (s0), v18
  li s1, NOMEM_BASE - 32
  vle32.v v10, (s1)

  # MASKED, INACTIVE SEGMENT PAST THE END OF RAM
  li t2, 0xdf
  vmv.s.x v0, t2
  vluxseg3ei32.v v11, (s0), v18, v0.t
  vsoxseg3ei32.v v11, (s0), v18, v0.t
  li t2, 0x20
  vmv.s.x v0, t2
  vloxseg2ei32.v v14, (s0), v18, v0.t

  # RESTART FROM SEGMENT 6, AND NOTHING TO DO
  li t0, 6
  csrw vstart, t0
  li s0, DATA_BASE + 0x2000
  vluxseg4ei32.v v1, (s0), v18
  li t0, 8
  csrw vstart, t0
  vluxseg4ei32.v v1, (s0), v18
  li s0, NOMAP_BASE
  vsetivli a2, 0, e32, m1, tu, mu
  vsoxseg4ei32.v v1, (s0), v18
  # GROUP RULES
  # EMUL times NF may not pass 8, and a segment load may not overlap its
  # index group at all.
  li a1, 4
  vsetvli t0, zero, e8, m8, tu, mu
  vmv.v.i v16, 0
  vmv.v.i v24, 0
  li s0, DATA_BASE + 0x1000
  li s1, DATA_BASE + 0x2000
  vsetvli t0, a1, e32, m4, tu, mu
  vluxseg2ei8.v v8, (s0), v16
  vluxseg3ei8.v v8, (s0), v16
  vsoxseg3ei8.v v8, (s1), v16
  vsetvli t0, a1, e32, m1, tu, mu
  vluxseg2ei32.v v16, (s0), v16
  vluxseg2ei32.v v16, (s0), v17
  vloxseg8ei32.v v24, (s0), v16
  vloxseg8ei32.v v25, (s0), v16
  vluxseg2ei32.v v16, (s0), v18
  vsetvli t0, zero, e8, m8, tu, mu
  vmv.v.i v16, 0
  vmv.v.i v24, 0
  vsetvli t0, a1, e32, m1, tu, mu
  vsuxseg2ei32.v v16, (s1), v16
  vsetvli t0, a1, e8, mf2, tu, mu
  vluxseg8ei32.v v8, (s0), v24
  vluxseg8ei64.v v8, (s0), v24
  PV_PASS

PV_EPILOGUE

  .data
  .align 6
segment_index8:
  .byte 0x00, 0x40, 0x08, 0x40, 0xf8, 0x10, 0x00, 0x80
  .align 3
segment_index16:
  .hword 0x0000, 0x0100, 0x0008, 0x0ff8, 0x0100, 0x0010, 0x0400, 0x0018
  .align 3
fault_index32:
  .word 0x000, 0x100, 0x040, 0x0c0, 0x200, 0xff8, 0x010, 0x300
