.include "pv_env.inc"
PV_PROLOGUE 0xa4093822299f31d0

  # ORDERED INDEXED STORE WITH REPEATED INDICES ACROSS A PAGE
  # Elements 0 to 5 land before the unmapped page, several on one address,
  # and element 6 faults; the handler maps the page and the store restarts.
  li a1, 12
  vsetvli a2, a1, e64, m1, tu, mu
  la a0, repeat_index
  vle64.v v1, (a0)
  vid.v v2
  vadd.vi v2, v2, 1
  PV_UNMAP DATA_BASE + 0x3000
  li a0, DATA_BASE + 0x2000
  vsoxei64.v v2, (a0), v1
  li a0, DATA_BASE + 0x2fd0
  vle64.v v3, (a0)

  # UNORDERED FORM, MASKED, WITH THE SAME INDICES
  li t1, 0x0f5b
  vmv.s.x v0, t1
  PV_UNMAP DATA_BASE + 0x3000
  li a0, DATA_BASE + 0x2000
  vsuxei64.v v1, (a0), v1, v0.t
  li a0, DATA_BASE + 0x2fd0
  vle64.v v4, (a0)

  # VILL AND WHOLE-REGISTER MOVE
  li a3, 0x04
  vsetvl a2, a1, a3
  vmv1r.v v5, v4
  vl1re8.v v6, (a0)
  PV_PASS

PV_EPILOGUE

  .data
  .align 6
repeat_index:
  .dword 0xff0, 0xff8, 0xff8, 0xff0, 0xfe8, 0xff8, 0x1000, 0x1000, 0xff8, 0x1008, 0x1000, 0xfd0
