.include "pv_env.inc"
PV_PROLOGUE 0x6b2d0f8e13c5a947

  # A masked store whose data group holds v0 reads v0 at two EEWs, once as
  # the mask (EEW 1) and once as data, which is a reserved encoding. The
  # unit traps on it with cause 2.
  li s1, DATA_BASE + 0x2000
  li a1, 4
  li t1, 0x5
  vsetvli t0, a1, e8, m1, tu, mu
  vmv.v.x v0, t1
  vsetvli t0, a1, e32, m1, tu, mu
  vse32.v v1, (s1), v0.t
  vse32.v v0, (s1), v0.t
  vse32.v v0, (s1)
  vsse8.v v0, (s1), zero, v0.t
  vsetvli t0, a1, e32, m2, tu, mu
  vse32.v v2, (s1), v0.t
  vse32.v v0, (s1), v0.t
  PV_PASS

PV_EPILOGUE
