.include "pv_env.inc"
PV_PROLOGUE 0x3141592653589793

.macro RECORD
  csrr t1, vtype
  sd a2, 0(s1)
  sd t1, 8(s1)
  addi s1, s1, 16
.endm

  li s1, DATA_BASE

  # IMMEDIATE FORMS
  li a1, 1000
  vsetvli a2, a1, e8, m8, ta, ma
  RECORD
  vsetvli a2, a1, e64, mf2, tu, mu
  RECORD
  vsetvli a2, zero, e16, mf4, ta, mu
  RECORD
  vsetvli a2, zero, e32, m4, tu, ma
  RECORD
  vsetivli a2, 31, e32, m1, ta, ma
  RECORD
  vsetivli a2, 0, e8, mf8, ta, ma
  RECORD
  li a1, 17
  vsetvli a2, a1, e16, m2, ta, ma
  RECORD

  # KEEP VL WITH RD AND RS1 ZERO
  vsetvli zero, zero, e32, m4, ta, ma
  csrr a2, vl
  RECORD

  # REGISTER FORM
  li a1, 77
  li a3, 0x0b
  vsetvl a2, a1, a3
  RECORD
  li a3, 0x00c0
  vsetvl a2, a1, a3
  RECORD

  # ILLEGAL VTYPE VALUES
  li a3, 0x04
  vsetvl a2, a1, a3
  RECORD
  li a3, 0x20
  vsetvl a2, a1, a3
  RECORD
  li a3, 0x100
  vsetvl a2, a1, a3
  RECORD
  vsetvli a2, a1, e64, mf8, ta, ma
  RECORD
  vsetvli a2, a1, e32, mf4, ta, ma
  RECORD
  vadd.vv v1, v2, v3
  vle8.v v4, (s1)
  vl1re8.v v5, (s1)
  csrr a2, vl
  RECORD
  vsetvli a2, a1, e16, mf4, tu, mu
  RECORD

  # VECTOR CSRS
  csrwi vxrm, 3
  csrwi vxsat, 1
  csrr t1, vcsr
  sd t1, 0(s1)
  csrwi vcsr, 4
  csrr t1, vxrm
  sd t1, 8(s1)
  csrr t1, vxsat
  sd t1, 16(s1)
  csrr t1, vlenb
  sd t1, 24(s1)
  csrwi vstart, 3
  csrr t1, vstart
  sd t1, 32(s1)
  csrwi vstart, 0
  csrw vl, a1
  PV_PASS

PV_EPILOGUE
