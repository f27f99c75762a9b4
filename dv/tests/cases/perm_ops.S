.include "pv_env.inc"
PV_PROLOGUE 0x510e527fade682d1

# Stores v16 to v23 at the result pointer and moves it on.
.macro KEEP
  vs8r.v v16, (t3)
  addi t3, t3, 512
.endm

# Stores a scalar result at the scalar pointer and moves it on.
.macro KEEP_X reg
  sd \reg, 0(t4)
  addi t4, t4, 8
.endm

  li a1, DATA_BASE
  vl8re8.v v8, (a1)
  addi a1, a1, 512
  vl8re8.v v24, (a1)
  la a5, masks
  vl1re8.v v0, (a5)
  addi a5, a5, 64
  vl1re8.v v1, (a5)
  addi a5, a5, 64
  vl1re8.v v2, (a5)
  li t3, DATA_BASE + 0x4000
  li t4, DATA_BASE + 0x1b000

  # SEW 8
  vsetvli a2, zero, e8, m1, tu, mu
  li a0, 0
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 1
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 63
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 64
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 0x100000000
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  vslideup.vi v16, v8, 3, v0.t
  KEEP
  vslidedown.vi v16, v8, 31
  KEEP
  vslide1up.vx v16, v8, a1
  KEEP
  vslide1down.vx v16, v8, a1
  KEEP
  vslide1down.vx v16, v8, a1, v0.t
  KEEP
  vrgather.vi v16, v8, 5
  KEEP
  vrgather.vi v16, v8, 31, v0.t
  KEEP
  vcompress.vm v16, v8, v1
  KEEP
  viota.m v16, v1
  KEEP
  viota.m v16, v1, v0.t
  KEEP
  vid.v v16
  KEEP
  vid.v v16, v0.t
  KEEP
  la a5, index_8
  vle8.v v24, (a5)
  vrgather.vv v16, v8, v24
  KEEP
  vrgather.vv v16, v8, v24, v0.t
  KEEP
  la a5, index_16
  vle16.v v4, (a5)
  vrgatherei16.vv v16, v8, v4
  KEEP
  vredsum.vs v16, v8, v24
  vredsum.vs v17, v8, v24, v0.t
  KEEP
  vredand.vs v16, v8, v24
  vredand.vs v17, v8, v24, v0.t
  KEEP
  vredor.vs v16, v8, v24
  vredor.vs v17, v8, v24, v0.t
  KEEP
  vredxor.vs v16, v8, v24
  vredxor.vs v17, v8, v24, v0.t
  KEEP
  vredminu.vs v16, v8, v24
  vredminu.vs v17, v8, v24, v0.t
  KEEP
  vredmin.vs v16, v8, v24
  vredmin.vs v17, v8, v24, v0.t
  KEEP
  vredmaxu.vs v16, v8, v24
  vredmaxu.vs v17, v8, v24, v0.t
  KEEP
  vredmax.vs v16, v8, v24
  vredmax.vs v17, v8, v24, v0.t
  KEEP
  vwredsumu.vs v16, v8, v24
  vwredsum.vs v17, v8, v24, v0.t
  KEEP
  vcpop.m a6, v1
  KEEP_X a6
  vcpop.m a6, v1, v0.t
  KEEP_X a6
  vcpop.m a6, v2
  KEEP_X a6
  vcpop.m a6, v2, v0.t
  KEEP_X a6
  vfirst.m a6, v1
  KEEP_X a6
  vfirst.m a6, v1, v0.t
  KEEP_X a6
  vfirst.m a6, v2
  KEEP_X a6
  vfirst.m a6, v2, v0.t
  KEEP_X a6
  vmsbf.m v16, v1
  vmsbf.m v17, v2
  vmsbf.m v18, v1, v0.t
  KEEP
  vmsif.m v16, v1
  vmsif.m v17, v2
  vmsif.m v18, v1, v0.t
  KEEP
  vmsof.m v16, v1
  vmsof.m v17, v2
  vmsof.m v18, v1, v0.t
  KEEP
  vmv.x.s a6, v8
  KEEP_X a6
  li a0, 0x8badf00dcafe1234
  vmv.s.x v16, a0
  KEEP
  # SEW 16
  vsetvli a2, zero, e16, m2, tu, mu
  li a0, 0
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 1
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 63
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 64
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 0x100000000
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  vslideup.vi v16, v8, 3, v0.t
  KEEP
  vslidedown.vi v16, v8, 31
  KEEP
  vslide1up.vx v16, v8, a1
  KEEP
  vslide1down.vx v16, v8, a1
  KEEP
  vslide1down.vx v16, v8, a1, v0.t
  KEEP
  vrgather.vi v16, v8, 5
  KEEP
  vrgather.vi v16, v8, 31, v0.t
  KEEP
  vcompress.vm v16, v8, v1
  KEEP
  viota.m v16, v1
  KEEP
  viota.m v16, v1, v0.t
  KEEP
  vid.v v16
  KEEP
  vid.v v16, v0.t
  KEEP
  la a5, index_16
  vle16.v v24, (a5)
  vrgather.vv v16, v8, v24
  KEEP
  vrgather.vv v16, v8, v24, v0.t
  KEEP
  la a5, index_16
  vle16.v v4, (a5)
  vrgatherei16.vv v16, v8, v4
  KEEP
  vredsum.vs v16, v8, v24
  vredsum.vs v17, v8, v24, v0.t
  KEEP
  vredand.vs v16, v8, v24
  vredand.vs v17, v8, v24, v0.t
  KEEP
  vredor.vs v16, v8, v24
  vredor.vs v17, v8, v24, v0.t
  KEEP
  vredxor.vs v16, v8, v24
  vredxor.vs v17, v8, v24, v0.t
  KEEP
  vredminu.vs v16, v8, v24
  vredminu.vs v17, v8, v24, v0.t
  KEEP
  vredmin.vs v16, v8, v24
  vredmin.vs v17, v8, v24, v0.t
  KEEP
  vredmaxu.vs v16, v8, v24
  vredmaxu.vs v17, v8, v24, v0.t
  KEEP
  vredmax.vs v16, v8, v24
  vredmax.vs v17, v8, v24, v0.t
  KEEP
  vwredsumu.vs v16, v8, v24
  vwredsum.vs v17, v8, v24, v0.t
  KEEP
  vcpop.m a6, v1
  KEEP_X a6
  vcpop.m a6, v1, v0.t
  KEEP_X a6
  vcpop.m a6, v2
  KEEP_X a6
  vcpop.m a6, v2, v0.t
  KEEP_X a6
  vfirst.m a6, v1
  KEEP_X a6
  vfirst.m a6, v1, v0.t
  KEEP_X a6
  vfirst.m a6, v2
  KEEP_X a6
  vfirst.m a6, v2, v0.t
  KEEP_X a6
  vmsbf.m v16, v1
  vmsbf.m v17, v2
  vmsbf.m v18, v1, v0.t
  KEEP
  vmsif.m v16, v1
  vmsif.m v17, v2
  vmsif.m v18, v1, v0.t
  KEEP
  vmsof.m v16, v1
  vmsof.m v17, v2
  vmsof.m v18, v1, v0.t
  KEEP
  vmv.x.s a6, v8
  KEEP_X a6
  li a0, 0x8badf00dcafe1234
  vmv.s.x v16, a0
  KEEP
  # SEW 32
  vsetvli a2, zero, e32, m2, tu, mu
  li a0, 0
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 1
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 31
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 32
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 0x100000000
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  vslideup.vi v16, v8, 3, v0.t
  KEEP
  vslidedown.vi v16, v8, 31
  KEEP
  vslide1up.vx v16, v8, a1
  KEEP
  vslide1down.vx v16, v8, a1
  KEEP
  vslide1down.vx v16, v8, a1, v0.t
  KEEP
  vrgather.vi v16, v8, 5
  KEEP
  vrgather.vi v16, v8, 31, v0.t
  KEEP
  vcompress.vm v16, v8, v1
  KEEP
  viota.m v16, v1
  KEEP
  viota.m v16, v1, v0.t
  KEEP
  vid.v v16
  KEEP
  vid.v v16, v0.t
  KEEP
  la a5, index_32
  vle32.v v24, (a5)
  vrgather.vv v16, v8, v24
  KEEP
  vrgather.vv v16, v8, v24, v0.t
  KEEP
  la a5, index_16
  vl1re16.v v4, (a5)
  vrgatherei16.vv v16, v8, v4
  KEEP
  vredsum.vs v16, v8, v24
  vredsum.vs v17, v8, v24, v0.t
  KEEP
  vredand.vs v16, v8, v24
  vredand.vs v17, v8, v24, v0.t
  KEEP
  vredor.vs v16, v8, v24
  vredor.vs v17, v8, v24, v0.t
  KEEP
  vredxor.vs v16, v8, v24
  vredxor.vs v17, v8, v24, v0.t
  KEEP
  vredminu.vs v16, v8, v24
  vredminu.vs v17, v8, v24, v0.t
  KEEP
  vredmin.vs v16, v8, v24
  vredmin.vs v17, v8, v24, v0.t
  KEEP
  vredmaxu.vs v16, v8, v24
  vredmaxu.vs v17, v8, v24, v0.t
  KEEP
  vredmax.vs v16, v8, v24
  vredmax.vs v17, v8, v24, v0.t
  KEEP
  vwredsumu.vs v16, v8, v24
  vwredsum.vs v17, v8, v24, v0.t
  KEEP
  vcpop.m a6, v1
  KEEP_X a6
  vcpop.m a6, v1, v0.t
  KEEP_X a6
  vcpop.m a6, v2
  KEEP_X a6
  vcpop.m a6, v2, v0.t
  KEEP_X a6
  vfirst.m a6, v1
  KEEP_X a6
  vfirst.m a6, v1, v0.t
  KEEP_X a6
  vfirst.m a6, v2
  KEEP_X a6
  vfirst.m a6, v2, v0.t
  KEEP_X a6
  vmsbf.m v16, v1
  vmsbf.m v17, v2
  vmsbf.m v18, v1, v0.t
  KEEP
  vmsif.m v16, v1
  vmsif.m v17, v2
  vmsif.m v18, v1, v0.t
  KEEP
  vmsof.m v16, v1
  vmsof.m v17, v2
  vmsof.m v18, v1, v0.t
  KEEP
  vmv.x.s a6, v8
  KEEP_X a6
  li a0, 0x8badf00dcafe1234
  vmv.s.x v16, a0
  KEEP
  # SEW 64
  vsetvli a2, zero, e64, m4, tu, mu
  li a0, 0
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 1
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 31
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 32
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  li a0, 0x100000000
  vslideup.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0
  KEEP
  vslidedown.vx v16, v8, a0, v0.t
  KEEP
  vrgather.vx v16, v8, a0
  KEEP
  vslideup.vi v16, v8, 3, v0.t
  KEEP
  vslidedown.vi v16, v8, 31
  KEEP
  vslide1up.vx v16, v8, a1
  KEEP
  vslide1down.vx v16, v8, a1
  KEEP
  vslide1down.vx v16, v8, a1, v0.t
  KEEP
  vrgather.vi v16, v8, 5
  KEEP
  vrgather.vi v16, v8, 31, v0.t
  KEEP
  vcompress.vm v16, v8, v1
  KEEP
  viota.m v16, v1
  KEEP
  viota.m v16, v1, v0.t
  KEEP
  vid.v v16
  KEEP
  vid.v v16, v0.t
  KEEP
  la a5, index_64
  vle64.v v24, (a5)
  vrgather.vv v16, v8, v24
  KEEP
  vrgather.vv v16, v8, v24, v0.t
  KEEP
  la a5, index_16
  vl1re16.v v4, (a5)
  vredsum.vs v16, v8, v24
  vredsum.vs v17, v8, v24, v0.t
  KEEP
  vredand.vs v16, v8, v24
  vredand.vs v17, v8, v24, v0.t
  KEEP
  vredor.vs v16, v8, v24
  vredor.vs v17, v8, v24, v0.t
  KEEP
  vredxor.vs v16, v8, v24
  vredxor.vs v17, v8, v24, v0.t
  KEEP
  vredminu.vs v16, v8, v24
  vredminu.vs v17, v8, v24, v0.t
  KEEP
  vredmin.vs v16, v8, v24
  vredmin.vs v17, v8, v24, v0.t
  KEEP
  vredmaxu.vs v16, v8, v24
  vredmaxu.vs v17, v8, v24, v0.t
  KEEP
  vredmax.vs v16, v8, v24
  vredmax.vs v17, v8, v24, v0.t
  KEEP
  vcpop.m a6, v1
  KEEP_X a6
  vcpop.m a6, v1, v0.t
  KEEP_X a6
  vcpop.m a6, v2
  KEEP_X a6
  vcpop.m a6, v2, v0.t
  KEEP_X a6
  vfirst.m a6, v1
  KEEP_X a6
  vfirst.m a6, v1, v0.t
  KEEP_X a6
  vfirst.m a6, v2
  KEEP_X a6
  vfirst.m a6, v2, v0.t
  KEEP_X a6
  vmsbf.m v16, v1
  vmsbf.m v17, v2
  vmsbf.m v18, v1, v0.t
  KEEP
  vmsif.m v16, v1
  vmsif.m v17, v2
  vmsif.m v18, v1, v0.t
  KEEP
  vmsof.m v16, v1
  vmsof.m v17, v2
  vmsof.m v18, v1, v0.t
  KEEP
  vmv.x.s a6, v8
  KEEP_X a6
  li a0, 0x8badf00dcafe1234
  vmv.s.x v16, a0
  KEEP

  # WHOLE-REGISTER MOVES
  vmv1r.v v16, v9
  vmv2r.v v18, v10
  vmv4r.v v20, v12
  KEEP
  vmv8r.v v16, v8
  KEEP

  # FP REDUCTIONS, SLIDES AND MOVES
  # Integer-valued data keep every sum exact, so any order gives one result
  vsetvli a2, zero, e32, m2, tu, mu
  vid.v v24
  vfcvt.f.xu.v v24, v24
  li a0, 0x3fc00000
  fmv.w.x fa0, a0
  vfmv.v.f v28, fa0
  vfredosum.vs v16, v24, v28
  vfredusum.vs v17, v24, v28, v0.t
  vfredmin.vs v18, v24, v28
  vfredmax.vs v19, v24, v28, v0.t
  vfwredosum.vs v20, v24, v28
  vfwredusum.vs v21, v24, v28, v0.t
  KEEP
  vfslide1up.vf v16, v24, fa0
  KEEP
  vfslide1down.vf v16, v24, fa0, v0.t
  KEEP
  vfmv.f.s fa1, v24
  fmv.x.d a6, fa1
  KEEP_X a6
  vfmv.s.f v16, fa0
  KEEP
  vsetvli a2, zero, e64, m4, tu, mu
  vid.v v24
  vfcvt.f.x.v v24, v24
  li a0, 0xc010000000000000
  fmv.d.x fa0, a0
  vfmv.s.f v28, fa0
  vfredosum.vs v16, v24, v28
  vfredusum.vs v17, v24, v28
  vfredmin.vs v18, v24, v28, v0.t
  vfredmax.vs v19, v24, v28
  KEEP
  vfslide1down.vf v16, v24, fa0
  KEEP
  vfmv.f.s fa1, v24
  fmv.x.d a6, fa1
  KEEP_X a6
  csrr a6, fflags
  KEEP_X a6

  # REDUCTIONS WITH NO ACTIVE ELEMENT
  # Only the unordered sums turn a NaN scalar into the canonical NaN
  vsetvli a2, zero, e64, m1, tu, mu
  li a0, 0x7ff0000000000001
  vmv.s.x v30, a0
  li a0, 0x7ff8000000000123
  vmv.s.x v31, a0
  vsetvli a2, zero, e32, m1, tu, mu
  li a0, 0x7f800001
  vmv.s.x v28, a0
  li a0, 0x7fc00123
  vmv.s.x v29, a0
  vmv1r.v v0, v2
  csrwi fflags, 0
  vfredosum.vs v16, v24, v28, v0.t
  vfredmax.vs v17, v24, v28, v0.t
  csrr a6, fflags
  KEEP_X a6
  vfredusum.vs v18, v24, v28, v0.t
  csrr a6, fflags
  KEEP_X a6
  csrwi fflags, 0
  vfredusum.vs v19, v24, v29, v0.t
  vfwredosum.vs v20, v24, v30, v0.t
  csrr a6, fflags
  KEEP_X a6
  vfwredusum.vs v21, v24, v30, v0.t
  vfwredusum.vs v22, v24, v31, v0.t
  csrr a6, fflags
  KEEP_X a6
  KEEP
  la a5, masks
  vl1re8.v v0, (a5)

  # VL BELOW VLMAX
  li a0, 13
  vsetvli a2, a0, e16, m1, tu, mu
  li a0, 2
  vslideup.vx v16, v8, a0
  vslidedown.vx v17, v8, a0
  vslide1down.vx v18, v8, a0
  vcompress.vm v19, v8, v1
  viota.m v20, v1
  vredsum.vs v21, v8, v8
  vmsbf.m v22, v1
  KEEP
  vcpop.m a6, v1
  KEEP_X a6
  vfirst.m a6, v2
  KEEP_X a6
  PV_PASS

PV_EPILOGUE

  .data
  .align 6
# v0 alternates, v1 is sparse and v2 is empty
masks:
  .dword 0x5555aaaa33cc0ff0, 0x5555aaaa33cc0ff0, 0x5555aaaa33cc0ff0, 0x5555aaaa33cc0ff0, 0x5555aaaa33cc0ff0, 0x5555aaaa33cc0ff0, 0x5555aaaa33cc0ff0, 0x5555aaaa33cc0ff0
  .dword 0x50002820410, 0x1010080000090020, 0x10000810050, 0x900040001000308, 0x100400a00022, 0x110003020040001, 0x80009001880004, 0x20092000a009480
  .dword 0, 0, 0, 0, 0, 0, 0, 0
index_8:
  .byte 157, 63, 30, 63, 63, 31, 64, 60
  .byte 21, 62, 179, 63, 34, 64, 63, 21
  .byte 36, 50, 205, 220, 64, 19, 19, 63
  .byte 214, 64, 64, 64, 51, 26, 43, 186
  .byte 106, 63, 46, 64, 39, 33, 26, 63
  .byte 21, 28, 102, 63, 60, 63, 28, 25
  .byte 63, 15, 63, 64, 20, 19, 79, 16
  .byte 55, 63, 132, 63, 66, 2, 19, 63
  .align 6
index_16:
  .half 13, 24, 64, 64, 34025, 64, 63, 9
  .half 38, 18, 64, 20, 64, 25, 44299, 64
  .half 42, 63, 63, 64, 19, 64, 9, 33
  .half 33, 35108, 16, 33, 39977, 58417, 22, 32
  .half 64, 64880, 39, 64, 44, 32, 49922, 36
  .half 63, 63, 42, 27, 0, 35, 0, 64
  .half 38, 63, 37247, 56261, 17, 63, 59164, 64
  .half 33, 63, 33, 64, 9, 63, 32, 63
  .align 6
index_32:
  .word 31, 18, 32, 1971264698, 17, 31, 31, 14
  .word 32, 32, 31, 32, 31, 32, 31, 31
  .word 32, 32, 1, 31, 3, 31, 32, 7
  .word 32, 12, 31, 32, 31, 2139520351, 23, 32
  .align 6
index_64:
  .dword 27, 27, 25, 32, 2, 31, 21251157164761243, 29
  .dword 32, 32, 31, 32, 32, 19, 32, 32
  .dword 3, 25, 21, 19, 32, 7, 31, 32
  .dword 2, 31, 5486170184602334614, 32, 24, 14255816870164569570, 31, 12
  .align 6
