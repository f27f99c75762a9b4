.include "pv_env.inc"
PV_PROLOGUE 0x3e91c5a7d0b24f68

  li t1, 0x0badcafe
  vsetvli t0, zero, e32, m8, tu, mu
  vmv.v.x v8, t1
  vmv.v.x v16, t1
  vmv.v.x v24, t1

  # INACTIVE ELEMENTS COVER AN UNMAPPED PAGE
  # Elements 0 to 63 are active and sit below the page, elements 64 to 255
  # are inactive and on it, so nothing traps.
  vsetvli t0, zero, e32, m1, tu, mu
  vmv.v.i v0, 0
  li a1, 2
  vsetvli t0, a1, e32, m1, tu, mu
  vmv.v.i v0, -1
  li a1, 256
  vsetvli t0, a1, e8, m8, tu, mu
  PV_UNMAP DATA_BASE + 0x3000
  li s0, DATA_BASE + 0x3000 - 64
  vle8.v v8, (s0), v0.t
  PV_UNMAP DATA_BASE + 0x5000
  li s1, DATA_BASE + 0x5000 - 64
  vse8.v v8, (s1), v0.t

  # WHOLE BEATS INACTIVE
  # Eight active and eight inactive 32-bit elements in turn.
  li t2, 0x00ff00ff
  vsetvli t0, zero, e32, m1, tu, mu
  vmv.v.x v0, t2
  li a1, 32
  vsetvli t0, a1, e32, m4, tu, mu
  li s0, DATA_BASE + 0x6000
  vle32.v v16, (s0), v0.t
  li s1, DATA_BASE + 0x7000
  vse32.v v16, (s1), v0.t
  vse32.v v16, (s1)
  vse32.v v16, (s1), v0.t
  li t2, 0x5555aaaa
  vsetvli t0, zero, e32, m1, tu, mu
  vmv.v.x v0, t2
  vsetvli t0, a1, e32, m4, tu, mu
  vse32.v v24, (s1), v0.t
  vle32.v v20, (s1)

  # ACTIVE ELEMENT 20 FAULTS AFTER INACTIVE ONES
  # The page fault is repaired and the load restarts from element 20. Past
  # the end of RAM the trap is skipped, so elements 0 to 19 stay written.
  li t2, 0xfff00f0f
  vsetvli t0, zero, e32, m1, tu, mu
  vmv.v.x v0, t2
  vsetvli t0, a1, e32, m4, tu, mu
  PV_UNMAP DATA_BASE + 0x9000
  li s0, DATA_BASE + 0x9000 - 80
  vle32.v v8, (s0), v0.t
  li s0, NOMEM_BASE - 80
  vle32.v v12, (s0), v0.t
  vse32.v v16, (s0), v0.t
  li s1, NOMEM_BASE - 128
  vle32.v v24, (s1)

  # INACTIVE ELEMENTS PAST THE END OF RAM
  li t2, 0x0000ffff
  vsetvli t0, zero, e32, m1, tu, mu
  vmv.v.x v0, t2
  vsetvli t0, a1, e16, m2, tu, mu
  li s0, NOMEM_BASE - 32
  vle16.v v4, (s0), v0.t
  vse16.v v4, (s0), v0.t
  vlse16.v v6, (s0), zero, v0.t

  # NO ACTIVE ELEMENT, NO ELEMENT AT ALL
  vsetvli t0, zero, e32, m1, tu, mu
  vmv.v.i v0, 0
  vsetvli t0, a1, e32, m4, tu, mu
  li s0, NOMAP_BASE
  vle32.v v8, (s0), v0.t
  vse32.v v8, (s0), v0.t
  vmv.v.i v0, -1
  li t0, 32
  csrw vstart, t0
  vle32.v v8, (s0), v0.t
  li t0, 40
  csrw vstart, t0
  vse32.v v8, (s0), v0.t
  vsetivli t0, 0, e32, m4, tu, mu
  vle32.v v8, (s0), v0.t
  vse32.v v8, (s0), v0.t
  PV_PASS

PV_EPILOGUE
