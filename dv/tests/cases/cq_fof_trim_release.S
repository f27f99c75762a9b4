.include "pv_env.inc"
PV_PROLOGUE 0x1f83d9abfb41bd6b

  # The list makes the read beat at DATA_BASE + 0x4080 answer with an error,
  # so every fault-only-first load below is trimmed to vl 32 at its fifth
  # beat while its later reads are still in flight. Each trim must return
  # the buffer space of beats 5 to 15, or the LMUL 8 loads behind run out of
  # load-buffer space and never complete.
  li s0, DATA_BASE + 0x4000
  li s1, DATA_BASE + 0x8000
  li s2, DATA_BASE + 0x10000

  # TRIM IN THE DISPATCH QUEUE
  li a1, 64
  vsetvli a2, a1, e64, m8, ta, ma
  li t1, DATA_BASE
  vle64.v v8, (t1)
  li t1, DATA_BASE + 0x1000
  vle64.v v16, (t1)
  vfdiv.vv v24, v8, v16
  vsetvli a2, a1, e64, m1, ta, ma
  vfadd.vv v1, v16, v17
  vfadd.vv v1, v17, v18
  vfadd.vv v1, v18, v19
  vfadd.vv v1, v19, v20
  vfadd.vv v1, v20, v21
  vfadd.vv v1, v21, v22
  vfadd.vv v1, v22, v23
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  vle32ff.v v8, (s0)
  csrr t2, vl
  sd t2, 0(s2)
  vsetvli a2, a1, e32, m8, ta, ma
  vle32.v v16, (s1)
  vse32.v v16, (s2)

  # TRIMS IN A LOOP, EACH FOLLOWED BY AN LMUL 8 LOAD
  li s3, 8
1:
  li a1, 128
  vsetvli a2, a1, e32, m8, ta, ma
  vle32ff.v v8, (s0)
  vsetvli a2, a1, e32, m8, ta, ma
  vle32.v v16, (s1)
  vadd.vv v24, v16, v24
  addi s1, s1, 512
  addi s3, s3, -1
  bnez s3, 1b
  addi s4, s2, 1024
  vse32.v v24, (s4)
  PV_PASS

PV_EPILOGUE
