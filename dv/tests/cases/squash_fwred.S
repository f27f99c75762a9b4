.include "pv_env.inc"
PV_PROLOGUE 0x5d1b7e0c93a4f268

  # SOURCES
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  vid.v v8
  vfcvt.f.xu.v v8, v8
  li t0, 0x3fa00000
  fmv.w.x fa1, t0
  vfmul.vf v8, v8, fa1
  li s0, DATA_BASE
  vle32.v v16, (s0)
  vfcvt.f.x.v v16, v16
  li t0, 0x3fe0000000000000
  fmv.d.x fa0, t0
  vsetivli zero, 1, e64, m1, ta, ma
  vfmv.s.f v24, fa0
  # A CSR read waits until every older vector instruction has completed.
  csrr t0, vstart

  # SQUASHED REDUCTIONS
  # Element 3 of the store lies on an unmapped page. Its trap squashes the
  # younger widening reductions at a point set by the MMU latency, and the
  # handler's return issues them again.
  PV_UNMAP DATA_BASE + 0x5000
  li s1, DATA_BASE + 0x5000 - 12
  li s2, DATA_BASE + 0x2000
  vsetvli a2, a1, e32, m8, ta, ma
  vse32.v v16, (s1)
  vfwredusum.vs v28, v8, v24
  vfwredusum.vs v29, v16, v24
  vsetivli zero, 1, e64, m1, ta, ma
  vse64.v v28, (s2)
  addi s2, s2, 8
  vse64.v v29, (s2)

  # REDUCTION AFTER THE RESTART
  vsetvli a2, a1, e32, m8, ta, ma
  vfwredusum.vs v30, v8, v24
  csrr t0, vstart
  PV_PASS

PV_EPILOGUE
