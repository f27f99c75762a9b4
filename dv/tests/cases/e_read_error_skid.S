.include "pv_env.inc"
PV_PROLOGUE 0x510e527f9b05688c

# Loads that meet a read error (+bad_beat_at) while a burst of another load
# holds the TCM check stage. In the last three sections the last burst of
# the load ahead reads bytes that the store before it writes, so that burst
# waits in the check stage for the store's write responses while the burst
# of the next load is offered. That burst starts at element 0, and the one
# ahead does not. The handler skips a load that traps.

  li s0, DATA_BASE + 0x0100
  li s1, DATA_BASE + 0x2141        # element 0 in the beat at 0x2140
  li s2, DATA_BASE + 0x3124        # element 12 in the beat at 0x3130
  li s3, DATA_BASE + 0x4100        # element 12 in the beat at 0x4130
  li s4, DATA_BASE + 0x5000
  li s5, DATA_BASE + 0x0120        # second burst of the loads ahead
  li s6, DATA_BASE + 0x51c0        # element 14 of the indexed load
  li s7, DATA_BASE + 0x2130        # element 8 in the beat at 0x2140
  li s8, DATA_BASE + 0x7000
  li s9, 16

  # SEGMENT STORE AND LOAD, THEN TWO LOADS OF THE BEAT AT 0x2140
  li a1, 16
  vsetvli t0, a1, e32, m2, ta, ma
  vssseg8e16.v v16, (s0), s9
  vlseg4e8.v v8, (s0)
  vadd.vv v4, v14, v12
  vadd.vv v4, v14, v12
  vadd.vv v4, v14, v12
  vadd.vv v4, v14, v12
  vadd.vv v4, v14, v12
  vadd.vv v4, v14, v12
  vle8.v v6, (s1)
  vadd.vv v4, v14, v12
  vse16.v v30, (s8)
  vadd.vv v4, v14, v12
  vle16.v v30, (s7)
  csrr t1, vl

  # UNIT-STRIDE LOAD, THEN A LOAD WITH ITS FIRST BEAT IN ERROR
  vmv.v.i v2, 5
hold_first:
  vse8.v v2, (s5)
  vle32.v v8, (s0)
  vle8.v v6, (s1)
  csrr t1, vl

  # SEGMENT LOAD, THEN A FAULT-ONLY-FIRST LOAD TRIMMED AT ELEMENT 12
  vse8.v v2, (s5)
  vlseg4e8.v v8, (s0)
  vle8ff.v v20, (s2)
  csrr t1, vl

  # INDEXED LOAD, THEN A FAULT-ONLY-FIRST LOAD OF WORDS TRIMMED AT ELEMENT 12
  li a1, 15
  vsetvli t0, a1, e32, m2, ta, ma
  vid.v v24
  vsll.vi v24, v24, 5
  vmv.v.i v2, 7
  vse32.v v2, (s6)
  vluxei32.v v16, (s4), v24
  vle32ff.v v28, (s3)
  csrr t1, vl
  vse32.v v28, (s4)
  PV_PASS

PV_EPILOGUE
