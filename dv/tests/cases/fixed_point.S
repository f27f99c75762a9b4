.include "pv_env.inc"
PV_PROLOGUE 0x2718281828459045

.macro ROUNDING_SET mode, out
  csrwi vxrm, \mode
  csrwi vxsat, 0
  vaaddu.vv v8, v1, v2
  vaadd.vv v9, v1, v2
  vasubu.vv v10, v1, v2
  vasub.vx v11, v1, a0
  vssrl.vv v12, v1, v2
  vssra.vi v13, v1, 3
  vnclipu.wv v14, v4, v2
  vnclip.wx v15, v4, a0
  vnclip.wi v16, v4, 0
  vsadd.vv v17, v1, v2
  vssubu.vx v18, v1, a0
  csrr t1, vxsat
  li t2, \out
  vs8r.v v8, (t2)
  sd t1, 0x400(t2)
.endm

  li a1, DATA_BASE
  vl1re8.v v1, (a1)
  addi a3, a1, 64
  vl1re8.v v2, (a3)
  addi a3, a1, 128
  vl2re8.v v4, (a3)
  li a0, 0x8000000000000007

  # SEW 8
  vsetvli a2, zero, e8, m1, tu, mu
  ROUNDING_SET 0, DATA_BASE + 0x1000
  ROUNDING_SET 1, DATA_BASE + 0x1800
  ROUNDING_SET 2, DATA_BASE + 0x2000
  ROUNDING_SET 3, DATA_BASE + 0x2800

  # SEW 32 WITH EDGE VALUES
  vsetvli a2, zero, e32, m1, tu, mu
  li t1, 0x80000000
  vmv.v.x v1, t1
  li t1, 0x7fffffff
  vmv.s.x v1, t1
  vmv.v.i v2, -1
  li t1, 0xffffffff7ffffff1
  vsetvli a2, zero, e64, m2, tu, mu
  vmv.v.x v4, t1
  vsetvli a2, zero, e32, m1, tu, mu
  ROUNDING_SET 0, DATA_BASE + 0x3000
  ROUNDING_SET 1, DATA_BASE + 0x3800
  ROUNDING_SET 2, DATA_BASE + 0x4000
  ROUNDING_SET 3, DATA_BASE + 0x4800

  # SEW 64
  vsetvli a2, zero, e64, m1, tu, mu
  addi a3, a1, 256
  vl1re8.v v1, (a3)
  addi a3, a1, 320
  vl1re8.v v2, (a3)
  csrwi vxrm, 1
  vaadd.vv v8, v1, v2
  vasubu.vv v9, v1, v2
  vssra.vv v10, v1, v2
  vsadd.vx v11, v1, a0
  vssub.vv v12, v1, v2
  li t2, DATA_BASE + 0x5000
  vs8r.v v8, (t2)
  PV_PASS

PV_EPILOGUE
