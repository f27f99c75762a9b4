.include "pv_env.inc"
PV_PROLOGUE 0xdcc702dc90d9613

  li a0, DATA_BASE
  csrr a1, vlenb
  slli a1, a1, 3
  vl8re8.v v0, (a0)
  add a0, a0, a1
  vl8re8.v v8, (a0)
  add a0, a0, a1
  vl8re8.v v16, (a0)
  add a0, a0, a1
  vl8re8.v v24, (a0)
  add a0, a0, a1
  csrwi vxrm, 3
  li a1, 99
  vsetvli a2, a1, e32, m4, tu, ma
  vrsub.vi v8, v0, 6, v0.t
  li t2, 0x801fc000
  vs4r.v v8, (t2)
  vmaxu.vv v8, v0, v8, v0.t
  li t2, 0x801fc100
  vs4r.v v8, (t2)
  li a0, 0x801f1eda
  PV_UNMAP 0x801f1000
  vse16.v v0, (a0)
  li t1, 0xdfdf32ce1bfd5ca4
  vaaddu.vx v20, v16, t1
  li t2, 0x801fc200
  vs4r.v v20, (t2)
  vmaxu.vv v4, v4, v20
  li t1, 0xd1e4322e00000000
  vssub.vx v20, v4, t1
  li t2, 0x801fc300
  vs4r.v v20, (t2)
  li a0, 0x801f0cb4
  vse32.v v4, (a0)
  vaadd.vv v8, v20, v16
  li t2, 0x801fc400
  vs4r.v v8, (t2)
  la a5, index_table_0
  vle8.v v8, (a5)
  li a0, 0x801fff04
  vluxei8.v v24, (a0), v8
  la a5, index_table_1
  vle16.v v12, (a5)
  li a0, 0x801f0004
  PV_UNMAP 0x801f8000
  vsoxei16.v v20, (a0), v12
  la a5, value_table_2
  vle32.v v20, (a5)
  li t2, 0x801fc500
  vs4r.v v20, (t2)
  csrwi vstart, 12
  la a5, index_table_4
  vle32.v v24, (a5)
  li a0, 0x801e0004
  csrwi vstart, 4
  vloxei32.v v12, (a0), v24
  li a0, 0x801e6e3c
  vle32.v v12, (a0)
  li t2, 0x801fc600
  vs4r.v v12, (t2)
  li a0, 0x801f8354
  vle16.v v26, (a0), v0.t
  csrwi vxsat, 0
  li a0, 0x80200000
  li a3, 768
  vlse32.v v4, (a0), a3
  la a5, value_table_6
  vle32.v v4, (a5)
  li t2, 0x801fc700
  vs4r.v v4, (t2)
  la a5, index_table_7
  vle32.v v4, (a5)
  li a0, 0x1e0004
  vloxei32.v v12, (a0), v4, v0.t
  li t1, 0x7fffffff
  vsll.vx v8, v8, t1
  li t2, 0x801fc800
  vs4r.v v8, (t2)
  li a0, 0x801e283c
  li a3, 4
  vsse32.v v24, (a0), a3, v0.t
  la a5, index_table_9
  vle64.v v24, (a5)
  li a0, 0x801e0004
  vsoxei64.v v16, (a0), v24, v0.t
  li t1, 0xffa6defc75b49c3b
  vmaxu.vx v8, v8, t1, v0.t
  li t2, 0x801fc900
  vs4r.v v8, (t2)
  li t1, 0x53541c00000001
  vasubu.vx v8, v28, t1
  li t2, 0x801fca00
  vs4r.v v8, (t2)
  csrwi vstart, 10
  csrwi vxrm, 1
  la a5, value_table_10
  vle32.v v28, (a5)
  vsaddu.vi v28, v24, 8, v0.t
  li t2, 0x801fcb00
  vs4r.v v28, (t2)
  vrsub.vi v28, v28, 10
  la a5, index_table_11
  vle32.v v4, (a5)
  li a0, 0x1e0004
  vloxei32.v v16, (a0), v4
  vsra.vi v4, v16, 10
  li t2, 0x801fcc00
  vs4r.v v4, (t2)
  la a5, index_table_12
  vle32.v v20, (a5)
  li a0, 0x1e0004
  vsuxei32.v v4, (a0), v20
  li a0, 0x801fd0aa
  li a3, 2
  PV_UNMAP 0x801fd000
  vlse16.v v10, (a0), a3, v0.t
  li t2, 0x801fcd00
  vs2r.v v10, (t2)
  li a0, 0x801f757c
  vse16.v v30, (a0)
  li a1, 0
  vsetvli a2, a1, e64, m1, ta, ma
  la a5, index_table_13
  vle64.v v10, (a5)
  li a0, 0x801e0008
  vloxei64.v v13, (a0), v10
  li t2, 0x801fcd80
  vs1r.v v13, (t2)
  li a0, 0x801f75fe
  li a3, -80
  vsse16.v v28, (a0), a3
  li a0, 0x801f5d10
  PV_UNMAP 0x801f5000
  vs8r.v v16, (a0)
  li t1, 0x628d04936f781c41
  vmin.vx v19, v3, t1
  li t2, 0x801fcdc0
  vs1r.v v19, (t2)
  li a0, 0x801fb3ef
  li a3, 1
  vlse8.v v15, (a0), a3, v0.t
  csrwi vxrm, 1
  la a5, index_table_14
  vle64.v v15, (a5)
  li a0, 0x801e0008
  vloxei64.v v4, (a0), v15
  la a5, index_table_15
  vle16.v v4, (a5)
  li a0, 0x801e8008
  vsuxei16.v v10, (a0), v4
  li a0, 0x801f14a8
  li a3, 272
  vlse64.v v10, (a0), a3, v0.t
  la a5, value_table_16
  vle64.v v21, (a5)
  li t2, 0x801fce00
  vs1r.v v21, (t2)
  li a0, 0x801eea64
  vle16.v v31, (a0)
  li t2, 0x801fce40
  vs1r.v v31, (t2)
  la a5, index_table_17
  vle32.v v17, (a5)
  li a0, 0x1e0008
  vsoxei32.v v11, (a0), v17
  li a0, 0x801f2440
  vle64.v v16, (a0)
  li t2, 0x801fce80
  vs1r.v v16, (t2)
  la a5, index_table_18
  vle64.v v16, (a5)
  li a0, 0x801e0008
  vluxei64.v v4, (a0), v16
  li a0, 0x801f7c98
  vle64.v v13, (a0)
  la a5, index_table_19
  vle32.v v26, (a5)
  li a0, 0x1e0008
  vluxei32.v v1, (a0), v26
  la a5, value_table_20
  vle64.v v10, (a5)
  li t2, 0x801fcec0
  vs1r.v v10, (t2)
  la a5, index_table_21
  vle8.v v19, (a5)
  li a0, 0x801fff08
  vluxei8.v v20, (a0), v19, v0.t
  li a1, 270
  vsetvli a2, a1, e16, m8, tu, mu
  li t1, 0x7fff
  vasubu.vx v8, v16, t1
  la a5, value_table_22
  vle16.v v8, (a5)
  li t2, 0x801fcf00
  vs8r.v v8, (t2)
  csrwi vxsat, 0
  la a5, value_table_23
  vle16.v v16, (a5)
  csrwi vstart, 5
  li a1, 27
  vsetvli a2, a1, e16, m2, ta, mu
  li a0, 0x801e2e10
  li a3, 128
  PV_UNMAP 0x801e3000
  vlse64.v v16, (a0), a3
  li t2, 0x801fd100
  vs8r.v v16, (t2)
  vadd.vv v16, v12, v22, v0.t
  li a1, 11
  vsetvli a2, a1, e16, mf2, ta, mu
  csrwi vstart, 8
  la a5, index_table_24
  vle32.v v16, (a5)
  li a0, 0x801e0002
  vloxei32.v v10, (a0), v16, v0.t
  li t2, 0x801fd300
  vs1r.v v10, (t2)
  la a5, index_table_25
  vle8.v v4, (a5)
  li a0, 0x801fff02
  vluxei8.v v9, (a0), v4, v0.t
  li t2, 0x801fd340
  vs1r.v v9, (t2)
  la a5, index_table_26
  vle16.v v18, (a5)
  li a0, 0x801f0002
  vluxei16.v v2, (a0), v18
  la a5, value_table_27
  vle16.v v21, (a5)
  li a1, 512
  vsetvli a2, a1, e8, m8, tu, mu
  li t1, 0x53
  vssrl.vx v8, v0, t1
  la a5, value_table_28
  vle8.v v0, (a5)
  li a1, 24
  vsetvli a2, a1, e8, m1, tu, mu
  vssrl.vi v16, v0, 28
  li a0, 0x801ecfac
  li a3, 4
  PV_UNMAP 0x801ed000
  vsse32.v v24, (a0), a3
  li a0, 0x801f7207
  vse8.v v2, (a0), v0.t
  la a5, value_table_29
  vle8.v v11, (a5)
  li t2, 0x801fd380
  vs1r.v v11, (t2)
  la a5, index_table_30
  vle8.v v11, (a5)
  li a0, 0x801fff01
  vsoxei8.v v5, (a0), v11
  la a5, value_table_32
  vle8.v v7, (a5)
  csrwi vstart, 17
  la a5, index_table_34
  vle16.v v2, (a5)
  li a0, 0x801f0001
  vloxei16.v v27, (a0), v2
  li t2, 0x801fd3c0
  vs2r.v v27, (t2)
  li a0, 0x801f8e42
  li a3, -1
  vlse8.v v7, (a0), a3
  li t2, 0x801fd440
  vs1r.v v7, (t2)
  li a0, 0x801e9a2e
  vse16.v v22, (a0), v0.t
  vminu.vv v31, v22, v5, v0.t
  li a0, 0x801f2f6a
  li a3, -2
  PV_UNMAP 0x801f2000
  vlse16.v v6, (a0), a3
  li a0, 0x801f5b30
  vle64.v v0, (a0)
  la a5, index_table_35
  vle64.v v8, (a5)
  li a0, 0x802e1369
  PV_UNMAP 0x801e5000
  vluxei64.v v6, (a0), v8
  li t2, 0x801fd480
  vs8r.v v6, (t2)
  la a5, index_table_36
  vle64.v v8, (a5)
  li a0, 0x801e0001
  vsoxei64.v v1, (a0), v8
  csrwi vstart, 3
  la a5, value_table_37
  vle8.v v29, (a5)
  li t2, 0x801fd680
  vs1r.v v29, (t2)
  la a5, index_table_38
  vle32.v v20, (a5)
  li a0, 0x801e0001
  PV_UNMAP 0x801f0000
  vsuxei32.v v2, (a0), v20
  la a5, value_table_39
  vle8.v v27, (a5)
  vasubu.vv v27, v14, v26
  li t2, 0x801fd6c0
  vs1r.v v27, (t2)
  la a5, index_table_40
  vle16.v v18, (a5)
  li a0, 0x801f0001
  PV_UNMAP 0x801fb000
  vluxei16.v v13, (a0), v18, v0.t
  li a0, 0x801f4f3c
  vse32.v v28, (a0)
  li a0, 0x801fbb78
  vse64.v v8, (a0)
  li a0, 0x801ece86
  vle16.v v12, (a0)
  la a5, index_table_41
  vle16.v v24, (a5)
  li a0, 0x801f0001
  PV_UNMAP 0x801f5000
  vsoxei16.v v1, (a0), v24
  li t1, 0x1
  vssubu.vx v27, v20, t1, v0.t
  li t2, 0x801fd700
  vs1r.v v27, (t2)
  la a5, index_table_42
  vle32.v v16, (a5)
  li a0, 0x801e0001
  vloxei32.v v20, (a0), v16, v0.t
  li t2, 0x801fd740
  vs4r.v v20, (t2)
  li a0, 0x801e83f8
  PV_UNMAP 0x801e8000
  vse64.v v8, (a0)
  li t1, 0xb3d194dd419ed37f
  vrsub.vx v20, v6, t1
  li t2, 0x801fd840
  vs1r.v v20, (t2)
  vsetivli a2, 0, e32, m8, ta, ma
  li a0, 0x801f9288
  vle32.v v8, (a0)
  li a1, 128
  vsetvli a2, a1, e8, m2, ta, ma
  la a5, value_table_43
  vle8.v v30, (a5)
  li a0, 0x801fe7fe
  vl1re16.v v26, (a0)
  li t1, 0x3c38533d122e8c12
  vor.vx v26, v14, t1
  li t2, 0x801fd880
  vs2r.v v26, (t2)
  la a5, value_table_44
  vle8.v v26, (a5)
  la a5, value_table_45
  vle8.v v28, (a5)
  vssub.vv v28, v28, v8
  li t2, 0x801fd900
  vs2r.v v28, (t2)
  li t1, 0x24b7b28287cacf80
  vmaxu.vx v28, v28, t1
  li t2, 0x801fd980
  vs2r.v v28, (t2)
  li a0, 0x801fda1f
  vle8.v v30, (a0), v0.t
  la a5, value_table_46
  vle8.v v4, (a5)
  li t2, 0x801fda00
  vs2r.v v4, (t2)
  la a5, index_table_47
  vle8.v v14, (a5)
  li a0, 0x801fff01
  PV_UNMAP 0x801ff000
  vluxei8.v v24, (a0), v14
  li a1, 64
  vsetvli a2, a1, e8, m1, tu, mu
  vaadd.vv v21, v24, v1
  li t2, 0x801fda80
  vs1r.v v21, (t2)
  li a0, 0x801e18a2
  vl2re16.v v8, (a0)
  la a5, index_table_48
  vle64.v v16, (a5)
  li a0, 0x801e0001
  PV_UNMAP 0x801ee000
  vluxei64.v v0, (a0), v16
  vsetivli a2, 1, e32, mf2, tu, mu
  la a5, index_table_49
  vle8.v v14, (a5)
  li a0, 0x801fff04
  PV_UNMAP 0x801ff000
  vsoxei8.v v19, (a0), v14, v0.t
  la a5, index_table_50
  vle8.v v6, (a5)
  li a0, 0x801fff04
  vloxei8.v v0, (a0), v6
  li t1, 0x9e8b7550d87b242a
  vssub.vx v31, v2, t1, v0.t
  li t2, 0x801fdac0
  vs1r.v v31, (t2)
  li a1, 7
  vsetvli a2, a1, e16, m1, ta, ma
  la a5, index_table_51
  vle16.v v31, (a5)
  li a0, 0x801f0002
  vluxei16.v v15, (a0), v31, v0.t
  li t2, 0x801fdb00
  vs1r.v v15, (t2)
  la a5, index_table_52
  vle32.v v12, (a5)
  li a0, 0x1e0002
  vluxei32.v v1, (a0), v12, v0.t
  la a5, index_table_53
  vle16.v v31, (a5)
  li a0, 0x801f0002
  vluxei16.v v23, (a0), v31, v0.t
  la a5, index_table_54
  vle32.v v22, (a5)
  li a0, 0x801e0002
  vloxei32.v v16, (a0), v22
  la a5, index_table_55
  vle8.v v18, (a5)
  li a0, 0x801fff02
  vloxei8.v v10, (a0), v18
  li t2, 0x801fdb40
  vs1r.v v10, (t2)
  la a5, index_table_56
  vle32.v v18, (a5)
  li a0, 0x801e0002
  vloxei32.v v14, (a0), v18
  li t2, 0x801fdb80
  vs2r.v v14, (t2)
  vmax.vv v6, v14, v14
  li t2, 0x801fdc00
  vs1r.v v6, (t2)
  la a5, value_table_57
  vle16.v v15, (a5)
  li t2, 0x801fdc40
  vs1r.v v15, (t2)
  li a1, 35
  vsetvli a2, a1, e16, m1, tu, ma
  csrwi vxsat, 0
  li a0, 0x801e30ba
  vse16.v v17, (a0)
  vand.vv v3, v8, v15
  li t2, 0x801fdc80
  vs1r.v v3, (t2)
  vsaddu.vv v14, v3, v25
  li t2, 0x801fdcc0
  vs1r.v v14, (t2)
  li a0, 0x801ef476
  li a3, 0
  PV_UNMAP 0x801ef000
  vlse8.v v19, (a0), a3
  li t2, 0x801fdd00
  vs1r.v v19, (t2)
  la a5, index_table_58
  vle16.v v20, (a5)
  li a0, 0x801f0002
  vsuxei16.v v25, (a0), v20
  li a0, 0x801e7af8
  li a3, 0
  vlse64.v v16, (a0), a3
  li t1, 0xe0aef53382527fff
  vsrl.vx v25, v16, t1
  la a5, index_table_60
  vle64.v v16, (a5)
  li a0, 0x801e0002
  PV_UNMAP 0x801f0000
  vsoxei64.v v15, (a0), v16
  la a5, index_table_61
  vle16.v v25, (a5)
  li a0, 0x801f0002
  vloxei16.v v29, (a0), v25, v0.t
  vmaxu.vv v20, v8, v7
  li t2, 0x801fdd40
  vs1r.v v20, (t2)
  la a5, index_table_62
  vle8.v v12, (a5)
  li a0, 0x801fff02
  vloxei8.v v4, (a0), v12
  li t2, 0x801fdd80
  vs1r.v v4, (t2)
  li a0, 0x801fe99c
  li a3, -4
  PV_UNMAP 0x801fe000
  vlse32.v v30, (a0), a3, v0.t
  li t2, 0x801fddc0
  vs2r.v v30, (t2)
  li a1, 1
  vsetvli a2, a1, e64, m1, tu, ma
  la a5, index_table_63
  vle32.v v9, (a5)
  li a0, 0x801e0008
  vloxei32.v v1, (a0), v9
  li t2, 0x801fde40
  vs1r.v v1, (t2)
  li t1, 0x447c006cb4ed2285
  vsub.vx v1, v9, t1
  li a0, 0x801ee08a
  li a3, -40
  vsse8.v v21, (a0), a3, v0.t
  li t1, 0x0
  vasubu.vx v6, v3, t1, v0.t
  li a0, 0x801e4aef
  vse8.v v23, (a0), v0.t
  la a5, value_table_64
  vle64.v v29, (a5)
  li t2, 0x801fde80
  vs1r.v v29, (t2)
  la a5, index_table_65
  vle16.v v28, (a5)
  li a0, 0x801f0008
  vloxei16.v v0, (a0), v28
  li t2, 0x801fdec0
  vs1r.v v0, (t2)
  la a5, index_table_66
  vle8.v v26, (a5)
  li a0, 0x801fff08
  vloxei8.v v17, (a0), v26
  la a5, value_table_67
  vle64.v v17, (a5)
  li t2, 0x801fdf00
  vs1r.v v17, (t2)
  la a5, index_table_68
  vle8.v v17, (a5)
  li a0, 0x801fff08
  vluxei8.v v3, (a0), v17
  li t2, 0x801fdf40
  vs1r.v v3, (t2)
  la a5, value_table_69
  vle64.v v0, (a5)
  li a1, 1
  vsetvli a2, a1, e32, m4, tu, ma
  la a5, index_table_70
  vle64.v v0, (a5)
  li a0, 0x801e0004
  vsuxei64.v v8, (a0), v0
  li a1, 25
  vsetvli a2, a1, e8, m1, ta, mu
  vssra.vv v0, v0, v12
  li t2, 0x801fdf80
  vs1r.v v0, (t2)
  li a0, 0x801f4ad0
  li a3, -4
  PV_UNMAP 0x801f4000
  vlse32.v v20, (a0), a3
  li a0, 0x801f4ade
  vl8re16.v v8, (a0)
  csrwi vstart, 2
  csrwi vxrm, 2
  li a0, 0x801ffffc
  li a3, 1
  PV_UNMAP 0x801ff000
  vlse8.v v21, (a0), a3
  la a5, index_table_72
  vle64.v v16, (a5)
  li a0, 0x801e0001
  PV_UNMAP 0x801f0000
  csrwi vstart, 21
  vsoxei64.v v8, (a0), v16
  csrwi vxrm, 0
  la a5, index_table_73
  vle16.v v16, (a5)
  li a0, 0x801f0001
  PV_UNMAP 0x801f3000
  vluxei16.v v30, (a0), v16
  li t2, 0x801fdfc0
  vs2r.v v30, (t2)
  la a5, index_table_74
  vle8.v v27, (a5)
  li a0, 0x801fff01
  PV_UNMAP 0x801ff000
  vluxei8.v v11, (a0), v27, v0.t
  li a1, 0
  vsetvli a2, a1, e16, mf4, tu, ma
  li a0, 0x801f28f4
  vle32.v v31, (a0)
  li t2, 0x801fe040
  vs1r.v v31, (t2)
  la a5, value_table_75
  vle16.v v31, (a5)
  li a0, 0x801e4b54
  vle8.v v5, (a0)
  la a5, index_table_76
  vle32.v v16, (a5)
  li a0, 0x801e0002
  vloxei32.v v10, (a0), v16
  li t2, 0x801fe080
  vs1r.v v10, (t2)
  la a5, index_table_77
  vle32.v v17, (a5)
  li a0, 0x801e0002
  vluxei32.v v1, (a0), v17
  li t2, 0x801fe0c0
  vs1r.v v1, (t2)
  la a5, index_table_78
  vle32.v v29, (a5)
  li a0, 0x801e0002
  vloxei32.v v23, (a0), v29, v0.t
  li t2, 0x801fe100
  vs1r.v v23, (t2)
  la a5, index_table_79
  vle64.v v18, (a5)
  li a0, 0x801e0002
  vluxei64.v v17, (a0), v18
  li t2, 0x801fe140
  vs1r.v v17, (t2)
  li t1, 0xffff
  vand.vx v3, v12, t1, v0.t
  vaadd.vv v18, v8, v3, v0.t
  li t2, 0x801fe180
  vs1r.v v18, (t2)
  la a5, index_table_80
  vle8.v v12, (a5)
  li a0, 0x801fff02
  vloxei8.v v3, (a0), v12
  li t2, 0x801fe1c0
  vs1r.v v3, (t2)
  vmin.vv v18, v3, v10, v0.t
  vsadd.vi v28, v18, -11, v0.t
  li t2, 0x801fe200
  vs1r.v v28, (t2)
  la a5, index_table_81
  vle32.v v6, (a5)
  li a0, 0x801e0002
  vsuxei32.v v1, (a0), v6, v0.t
  la a5, index_table_82
  vle8.v v20, (a5)
  li a0, 0x801fff02
  vsoxei8.v v28, (a0), v20
  la a5, value_table_83
  vle16.v v26, (a5)
  li t2, 0x801fe240
  vs1r.v v26, (t2)
  la a5, index_table_84
  vle32.v v9, (a5)
  li a0, 0x801e0002
  vloxei32.v v24, (a0), v9, v0.t
  li t2, 0x801fe280
  vs1r.v v24, (t2)
  la a5, index_table_85
  vle16.v v24, (a5)
  li a0, 0x801f0002
  vsuxei16.v v17, (a0), v24, v0.t
  vor.vi v9, v24, 6, v0.t
  li t2, 0x801fe2c0
  vs1r.v v9, (t2)
  la a5, index_table_86
  vle8.v v9, (a5)
  li a0, 0x801fff02
  vsuxei8.v v2, (a0), v9, v0.t
  la a5, index_table_87
  vle64.v v9, (a5)
  li a0, 0x801e0002
  vsoxei64.v v0, (a0), v9
  la a5, index_table_88
  vle64.v v29, (a5)
  li a0, 0x801e0002
  vluxei64.v v22, (a0), v29
  la a5, index_table_89
  vle64.v v19, (a5)
  li a0, 0x802d09aa
  vsoxei64.v v24, (a0), v19, v0.t
  li a0, 0x801e5e80
  vle64.v v2, (a0), v0.t
  li t1, 0xffff
  vsaddu.vx v18, v24, t1
  li t2, 0x801fe300
  vs1r.v v18, (t2)
  la a5, index_table_90
  vle16.v v23, (a5)
  li a0, 0x801f0002
  vluxei16.v v0, (a0), v23
  li t2, 0x801fe340
  vs1r.v v0, (t2)
  la a5, index_table_91
  vle32.v v31, (a5)
  li a0, 0x801e0002
  vloxei32.v v24, (a0), v31
  li t2, 0x801fe380
  vs1r.v v24, (t2)
  li a0, 0x801f1df8
  vse64.v v8, (a0)
  la a5, index_table_92
  vle16.v v28, (a5)
  li a0, 0x801f0002
  vsuxei16.v v9, (a0), v28
  li a0, 0x801fa384
  li a3, 4
  vlse32.v v20, (a0), a3
  li t2, 0x801fe3c0
  vs1r.v v20, (t2)
  li a0, 0x801ef254
  vle32.v v21, (a0)
  li t2, 0x801fe400
  vs1r.v v21, (t2)
  la a5, index_table_93
  vle64.v v27, (a5)
  li a0, 0x8029e7c6
  vsuxei64.v v19, (a0), v27
  li t1, 0xcf62437f59f06d4a
  vrsub.vx v21, v21, t1, v0.t
  li t2, 0x801fe440
  vs1r.v v21, (t2)
  la a5, index_table_94
  vle64.v v10, (a5)
  li a0, 0x801e0002
  vloxei64.v v11, (a0), v10
  la a5, index_table_95
  vle32.v v15, (a5)
  li a0, 0x801e0002
  vsoxei32.v v17, (a0), v15
  li a1, 22
  vsetvli a2, a1, e64, m4, tu, mu
  li a0, 0x801f9bc8
  vl1re64.v v30, (a0)
  la a5, index_table_96
  vle16.v v13, (a5)
  li a0, 0x801f0008
  PV_UNMAP 0x801f8000
  vloxei16.v v24, (a0), v13, v0.t
  li t1, 0xffffffffffffffff
  vsrl.vx v28, v12, t1, v0.t
  la a5, index_table_97
  vle16.v v27, (a5)
  li a0, 0x801f0008
  vsoxei16.v v0, (a0), v27
  csrwi vstart, 0
  li a1, 1
  vsetvli a2, a1, e8, m4, tu, mu
  la a5, value_table_99
  vle8.v v28, (a5)
  li t2, 0x801fe480
  vs4r.v v28, (t2)
  li a0, 0x801fcbac
  vs2r.v v2, (a0)
  li a1, 45
  vsetvli a2, a1, e64, m8, tu, mu
  li a1, 21
  vsetvli a2, a1, e16, mf2, tu, mu
  li a0, 0x801eb0a0
  vle64.v v20, (a0), v0.t
  la a5, index_table_100
  vle64.v v10, (a5)
  li a0, 0x801e0002
  vloxei64.v v3, (a0), v10
  li t2, 0x801fe580
  vs2r.v v3, (t2)
  la a5, value_table_101
  vle16.v v3, (a5)
  li a1, 1
  vsetvli a2, a1, e32, m2, ta, mu
  li a0, 0x801e9435
  vle8.v v20, (a0), v0.t
  li t1, 0x75b9ec22f12b0eee
  vssrl.vx v24, v20, t1, v0.t
  li a0, 0x801e509c
  vle32.v v18, (a0)
  li t2, 0x801fe600
  vs2r.v v18, (t2)
  li a0, 0x801e48f6
  vl1re16.v v27, (a0)
  li t2, 0x801fe680
  vs1r.v v27, (t2)
  la a5, index_table_102
  vle64.v v28, (a5)
  li a0, 0x801e0004
  vloxei64.v v16, (a0), v28
  li t2, 0x801fe6c0
  vs4r.v v16, (t2)
  la a5, index_table_103
  vle32.v v2, (a5)
  li a0, 0x801e0004
  PV_UNMAP 0x801fe000
  vluxei32.v v22, (a0), v2
  li a0, 0x801e357b
  vle8.v v29, (a0)
  li t2, 0x801fe7c0
  vs1r.v v29, (t2)
  li a0, 0x801f9764
  vse32.v v12, (a0)
  li a1, 21
  vsetvli a2, a1, e64, m1, tu, mu
  csrwi vxrm, 2
  la a5, value_table_105
  vle64.v v14, (a5)
  li t2, 0x801fe800
  vs1r.v v14, (t2)
  li a0, 0x801ebe14
  vs8r.v v8, (a0)
  la a5, index_table_106
  vle64.v v15, (a5)
  li a0, 0x80282988
  PV_UNMAP 0x801e0000
  vloxei64.v v26, (a0), v15, v0.t
  li t1, 0x7fffffffffffffff
  vasubu.vx v26, v26, t1
  la a5, index_table_107
  vle64.v v18, (a5)
  li a0, 0x801e0008
  vluxei64.v v0, (a0), v18
  li t2, 0x801fe840
  vs1r.v v0, (t2)
  la a5, index_table_108
  vle64.v v11, (a5)
  li a0, 0x801e0008
  PV_UNMAP 0x801ec000
  csrwi vstart, 5
  vsuxei64.v v31, (a0), v11
  la a5, index_table_109
  vle32.v v18, (a5)
  li a0, 0x801e0008
  vloxei32.v v3, (a0), v18
  li a0, 0x801f71d7
  li a3, 1
  vlse8.v v25, (a0), a3, v0.t
  li t2, 0x801fe880
  vs1r.v v25, (t2)
  li a1, 1
  vsetvli a2, a1, e8, m8, tu, mu
  la a5, value_table_110
  vle8.v v8, (a5)
  li a0, 0x801eb297
  li a3, -22
  vsse8.v v24, (a0), a3
  li t1, 0x0
  vadd.vx v0, v16, t1
  li t2, 0x801fe8c0
  vs8r.v v0, (t2)
  li t1, 0x1
  vasub.vx v0, v0, t1
  li t2, 0x801feac0
  vs8r.v v0, (t2)
  li a1, 1
  vsetvli a2, a1, e8, mf2, tu, mu
  vrsub.vi v0, v16, -11
  li t2, 0x801fecc0
  vs1r.v v0, (t2)
  la a5, index_table_111
  vle64.v v16, (a5)
  li a0, 0x801e0001
  vloxei64.v v21, (a0), v16
  li t2, 0x801fed00
  vs4r.v v21, (t2)
  la a5, value_table_112
  vle8.v v13, (a5)
  la a5, index_table_113
  vle8.v v21, (a5)
  li a0, 0x801fff01
  vsoxei8.v v1, (a0), v21
  la a5, index_table_114
  vle8.v v13, (a5)
  li a0, 0x801ffe81
  vsoxei8.v v28, (a0), v13, v0.t
  li a0, 0x801e5fce
  li a3, -744
  vlse16.v v9, (a0), a3
  vxor.vi v22, v30, -11, v0.t
  li t2, 0x801fee00
  vs1r.v v22, (t2)
  li a0, 0x801e2d00
  vle32.v v18, (a0)
  li t2, 0x801fee40
  vs2r.v v18, (t2)
  li a0, 0x801fb3f8
  PV_UNMAP 0x801fb000
  vle64.v v12, (a0)
  li t2, 0x801feec0
  vs4r.v v12, (t2)
  li t1, 0x9f4e2ec7b4836ba5
  vssra.vx v17, v12, t1
  li t2, 0x801fefc0
  vs1r.v v17, (t2)
  li a0, 0x801e8dd6
  li a3, -2
  vsse16.v v31, (a0), a3
  li a0, 0x801ed130
  li a3, -8
  PV_UNMAP 0x801ed000
  vlse64.v v28, (a0), a3
  la a5, index_table_116
  vle64.v v28, (a5)
  li a0, 0x801e0001
  vluxei64.v v20, (a0), v28
  li a0, 0x80200000
  vle64.v v28, (a0)
  vor.vi v19, v28, -2
  li a0, 0x801e428d
  vle8.v v11, (a0)
  li a0, 0x801fa8d4
  PV_UNMAP 0x801fa000
  vl2re32.v v12, (a0)
  li t2, 0x801ff000
  vs2r.v v12, (t2)
  li a0, 0x801eca8c
  vle8.v v30, (a0)
  li t2, 0x801ff080
  vs1r.v v30, (t2)
  li a0, 0x801f1ad8
  vs2r.v v8, (a0)
  li a0, 0x801fa6af
  vs1r.v v5, (a0)
  la a5, index_table_117
  vle32.v v30, (a5)
  li a0, 0x801e0001
  vsuxei32.v v10, (a0), v30, v0.t
  la a5, index_table_118
  vle8.v v0, (a5)
  li a0, 0x801fff01
  PV_UNMAP 0x801ff000
  vsoxei8.v v25, (a0), v0
  vsub.vv v17, v30, v22
  li t2, 0x801ff0c0
  vs1r.v v17, (t2)
  li t1, 0x34b3c26852997480
  vaaddu.vx v17, v1, t1
  li t2, 0x801ff100
  vs1r.v v17, (t2)
  vssra.vv v13, v17, v16
  li t2, 0x801ff140
  vs1r.v v13, (t2)
  la a5, index_table_119
  vle16.v v14, (a5)
  li a0, 0x801f0001
  vsoxei16.v v30, (a0), v14
  li a0, 0x801ff438
  li a3, -8
  vlse64.v v16, (a0), a3
  la a5, index_table_120
  vle8.v v3, (a5)
  li a0, 0x801fff01
  vloxei8.v v19, (a0), v3
  li t2, 0x801ff180
  vs1r.v v19, (t2)
  csrwi vxrm, 2
  li a1, 32
  vsetvli a2, a1, e8, mf2, ta, mu
  la a5, index_table_123
  vle32.v v28, (a5)
  li a0, 0x801e0001
  vluxei32.v v15, (a0), v28
  la a5, value_table_124
  vle8.v v15, (a5)
  la a5, index_table_127
  vle32.v v6, (a5)
  li a0, 0x801e0001
  vloxei32.v v29, (a0), v6
  li t2, 0x801ff1c0
  vs2r.v v29, (t2)
  la a5, value_table_128
  vle8.v v6, (a5)
  li t1, 0xe70f382eb204ba29
  vaadd.vx v24, v6, t1, v0.t
  li t2, 0x801ff240
  vs1r.v v24, (t2)
  la a5, index_table_129
  vle32.v v24, (a5)
  li a0, 0x801e0001
  vloxei32.v v10, (a0), v24
  li a1, 16
  vsetvli a2, a1, e8, mf4, tu, mu
  li a0, 0x801f975f
  vl4re8.v v16, (a0)
  li t2, 0x801ff280
  vs4r.v v16, (t2)
  la a5, index_table_130
  vle32.v v16, (a5)
  li a0, 0x801e0001
  vsuxei32.v v27, (a0), v16
  PV_PASS

PV_EPILOGUE

  .data
  .align 6
index_table_0:
  .byte 180, 88, 60, 40, 96, 60, 108, 212
  .byte 224, 176, 40, 244, 44, 148, 116, 36
  .byte 20, 120, 48, 40, 28, 96, 208, 216
  .byte 164, 224, 88, 228, 244, 148, 52, 72
  .byte 116, 4, 84, 52, 72, 168, 192, 244
  .byte 84, 88, 116, 208, 96, 100, 48, 220
  .byte 140, 28, 232, 16, 208, 36, 112, 236
  .byte 16, 56, 232, 80, 180, 236, 164, 192
  .align 6
index_table_1:
  .half 32772, 32760, 32768, 32760, 32772, 32764, 32760, 32764
  .half 32772, 32772, 32764, 32768, 32768, 32760, 32768, 32760
  .half 32764, 32768, 32764, 32764, 32760, 32760, 32772, 32772
  .half 32768, 32768, 32772, 32764, 32764, 32768, 32764, 32760
  .half 32760, 32760, 32760, 32764, 32764, 32772, 32764, 32760
  .half 32760, 32764, 32768, 32764, 32772, 32764, 32764, 32772
  .half 32772, 32768, 32764, 32764, 32772, 32768, 32760, 32760
  .half 32760, 32764, 32772, 32772, 32772, 32768, 32772, 32760
  .align 6
value_table_2:
  .word 2147483648, 3793470123, 3100054434, 237833676, 2205812147, 2147483647, 4294967294, 4294967295
  .word 3688517159, 4294967294, 4294967294, 41418059, 3704207539, 1201794929, 2147483648, 2106950598
  .word 806973259, 2147483648, 3371729857, 3883991777, 3810629085, 2147483648, 1461704319, 800026857
  .word 2, 4294967295, 1725797765, 3266565244, 4294967294, 4294967295, 4294967295, 3467416771
  .word 2147483647, 4294967294, 4180174617, 1114541917, 2147483647, 2147483648, 2147483648, 796357158
  .word 2360087377, 1997736672, 4294967294, 2, 1, 4294967295, 2147483648, 3186188348
  .word 240491926, 1, 2147483647, 3112015616, 1340783866, 1573960183, 2473103925, 3701381959
  .word 1, 2147483647, 2147483647, 0, 2731944781, 45361065, 2, 2
  .align 6
index_table_3:
  .dword 65536, 65532, 65536, 65540, 65540, 65528, 65540, 65540
  .dword 65540, 65528, 65536, 65536, 65540, 65540, 65532, 65532
  .dword 65540, 65532, 65540, 65528, 65540, 65536, 65532, 65532
  .dword 65532, 65528, 65540, 65528, 65532, 65536, 65532, 65536
  .dword 65536, 65528, 65536, 65528, 65528, 65528, 65540, 65540
  .dword 65528, 65532, 65532, 65536, 65540, 65532, 65540, 65532
  .dword 65536, 65536, 65540, 65532, 65536, 65540, 65536, 65532
  .dword 65528, 65528, 65540, 65532, 65528, 65540, 65536, 65528
  .align 6
index_table_4:
  .word 113508, 70208, 3316, 624, 85412, 130612, 58644, 67096
  .word 6976, 98868, 116272, 2296, 75932, 9944, 80908, 128132
  .word 98740, 27136, 113072, 34976, 88676, 84068, 124880, 105888
  .word 41364, 15252, 19296, 28224, 55680, 65968, 101304, 118120
  .word 39360, 70084, 124928, 38764, 66780, 26524, 47376, 39844
  .word 114812, 82288, 57688, 84940, 19472, 128708, 54128, 109868
  .word 89376, 46824, 90736, 31204, 23652, 27528, 126652, 36492
  .word 104264, 74712, 84460, 84616, 94656, 56672, 63892, 92600
  .align 6
index_table_5:
  .dword 65532, 65528, 65532, 65532, 65532, 65540, 65528, 65528
  .dword 65532, 65540, 65536, 65536, 65540, 65528, 65540, 65536
  .dword 65540, 65532, 65532, 65528, 65528, 65528, 65528, 65540
  .dword 65540, 65528, 65536, 65536, 65536, 65528, 65528, 65532
  .dword 65532, 65532, 65536, 65540, 65528, 65540, 65536, 65536
  .dword 65540, 65540, 65532, 65528, 65536, 65532, 65536, 65536
  .dword 65536, 65532, 65528, 65536, 65536, 65536, 65540, 65528
  .dword 65528, 65532, 65528, 65540, 65532, 65532, 65540, 65532
  .align 6
value_table_6:
  .word 2892493668, 3207433487, 2147483648, 3614178245, 2, 4294967295, 4089904332, 3447975690
  .word 0, 4294967294, 2147483648, 2147483648, 2, 1809798343, 1404097261, 1793641394
  .word 818009353, 0, 1514582445, 4294967294, 4249739834, 1, 1877535623, 430459030
  .word 2147483648, 2147483647, 3466987168, 2147483647, 4058694388, 669927762, 2, 2
  .word 0, 1, 1, 4294967294, 1920076102, 2068931650, 4294967294, 2
  .word 328385226, 3584276522, 4294967294, 4294967294, 4294967294, 4294967295, 5928146, 4231493447
  .word 1191698638, 2147483647, 0, 2943229505, 2147483648, 2, 0, 1
  .word 4294967294, 2149454578, 2147483647, 0, 0, 4294967294, 132953633, 2147483648
  .align 6
index_table_7:
  .word 2147559608, 2147501044, 2147599388, 2147570832, 2147567764, 2147581256, 2147567784, 2147603548
  .word 2147488172, 2147582876, 2147491892, 2147503564, 2147603012, 2147557824, 2147495292, 2147511112
  .word 2147509904, 2147537256, 2147540416, 2147594288, 2147521476, 2147542564, 2147539060, 2147485396
  .word 2147564836, 2147612664, 2147602024, 2147563320, 2147583820, 2147522456, 2147498936, 2147561280
  .word 2147518236, 2147519932, 2147506876, 2147559540, 2147485248, 2147500232, 2147580728, 2147520996
  .word 2147521536, 2147541428, 2147487604, 2147540072, 2147595316, 2147576104, 2147584768, 2147510204
  .word 2147589596, 2147582432, 2147598412, 2147577968, 2147521376, 2147521156, 2147497016, 2147552756
  .word 2147500748, 2147531648, 2147527836, 2147603256, 2147614716, 2147586416, 2147500984, 2147487812
  .align 6
index_table_8:
  .byte 244, 144, 92, 116, 204, 132, 180, 68
  .byte 8, 212, 168, 240, 52, 120, 32, 108
  .byte 68, 4, 96, 220, 32, 244, 156, 228
  .byte 88, 12, 40, 72, 92, 120, 220, 36
  .byte 196, 84, 84, 144, 220, 44, 24, 144
  .byte 220, 164, 88, 48, 68, 244, 128, 100
  .byte 44, 192, 172, 128, 140, 148, 32, 116
  .byte 168, 4, 116, 64, 4, 192, 236, 216
  .align 6
index_table_9:
  .dword 29264, 118308, 38740, 6968, 54888, 40196, 7712, 39980
  .dword 44716, 57816, 114972, 17256, 114780, 6072, 69388, 56148
  .dword 102964, 94276, 117696, 89332, 124136, 67916, 33208, 30648
  .dword 23028, 1120, 112308, 34752, 24608, 89072, 58712, 37556
  .dword 52296, 8160, 124584, 82712, 30004, 88904, 108628, 6088
  .dword 30688, 15928, 19848, 118804, 36948, 117116, 119452, 96904
  .dword 70224, 86516, 117072, 25396, 101900, 49024, 93268, 80356
  .dword 38876, 66552, 118840, 68304, 4444, 98272, 86980, 21172
  .align 6
value_table_10:
  .word 4294967294, 2853814506, 4184128878, 1141140911, 4294967294, 4294967295, 3965976947, 2147483648
  .word 4294967295, 2, 2, 3200007965, 4294967294, 4294967294, 2640407294, 4294967294
  .word 1566921824, 513733218, 2866183714, 0, 3338320354, 2, 0, 4294967295
  .word 2332079052, 3351652491, 2, 3312301379, 986225066, 1, 709650535, 436189429
  .word 3314197049, 2288541728, 1, 2, 4294967294, 2633017208, 1, 2147483648
  .word 0, 2, 4151813460, 1364719477, 1, 1668321842, 4144513266, 2
  .word 1885896282, 4294967294, 0, 2147483648, 718644664, 4294967295, 4032811118, 0
  .word 761925921, 1282121286, 2825742764, 1203592539, 0, 4294967294, 2147483647, 321531380
  .align 6
index_table_11:
  .word 2147549184, 2147549180, 2147549176, 2147549180, 2147549188, 2147549176, 2147549188, 2147549180
  .word 2147549188, 2147549188, 2147549180, 2147549184, 2147549176, 2147549176, 2147549180, 2147549180
  .word 2147549188, 2147549176, 2147549184, 2147549176, 2147549188, 2147549188, 2147549180, 2147549176
  .word 2147549180, 2147549184, 2147549180, 2147549176, 2147549188, 2147549188, 2147549180, 2147549180
  .word 2147549184, 2147549188, 2147549176, 2147549188, 2147549188, 2147549184, 2147549184, 2147549184
  .word 2147549188, 2147549188, 2147549180, 2147549180, 2147549180, 2147549184, 2147549188, 2147549176
  .word 2147614716, 2147549176, 2147549176, 2147549184, 2147549176, 2147549176, 2147549176, 2147549184
  .word 2147549184, 2147549176, 2147549176, 2147549184, 2147549176, 2147549176, 2147549180, 2147549176
  .align 6
index_table_12:
  .word 2147581652, 2147601880, 2147609068, 2147588300, 2147520400, 2147514836, 2147517296, 2147563704
  .word 2147498576, 2147495636, 2147613900, 2147573692, 2147511332, 2147528896, 2147560436, 2147589252
  .word 2147498928, 2147534316, 2147486776, 2147613196, 2147608184, 2147525540, 2147613224, 2147595224
  .word 2147613172, 2147553432, 2147611392, 2147528316, 2147612176, 2147538956, 2147527192, 2147500356
  .word 2147602084, 2147559628, 2147497416, 2147513348, 2147580328, 2147532804, 2147556000, 2147607328
  .word 2147550948, 2147579032, 2147551072, 2147589068, 2147603572, 2147500464, 2147580108, 2147514112
  .word 2147557936, 2147550172, 2147607352, 2147556452, 2147581288, 2147593416, 2147508808, 2147563332
  .word 2147602684, 2147533668, 2147485916, 2147508608, 2147591708, 2147546900, 2147527724, 2147588952
  .align 6
index_table_13:
  .dword 85872
  .align 6
index_table_14:
  .dword 65536
  .align 6
index_table_15:
  .half 48352
  .align 6
value_table_16:
  .dword 7644648643136532071, 2751829272251392895, 18446744073709551615, 18446744073709551614, 5076037682578473845, 18446744073709551614, 15592611313688884108, 2
  .align 6
index_table_17:
  .word 2147610384
  .align 6
index_table_18:
  .dword 86112
  .align 6
index_table_19:
  .word 2147483736
  .align 6
value_table_20:
  .dword 10000323316420176014, 0, 9223372036854775807, 1, 3384901057345893692, 16040491947951385429, 8477751297341478668, 3062927717243472952
  .align 6
index_table_21:
  .byte 128
  .align 6
value_table_22:
  .half 28943, 1, 12967, 2, 32767, 57248, 32767, 32767
  .half 2, 1, 0, 5290, 46707, 40163, 16154, 16857
  .half 19613, 65535, 12832, 62060, 65535, 65534, 2, 48548
  .half 2815, 65535, 7388, 1, 65535, 32768, 1, 32767
  .half 64163, 39154, 1, 41795, 1, 65535, 32768, 2
  .half 0, 1, 32768, 2, 2, 2, 32768, 1
  .half 36593, 48968, 32767, 12043, 32768, 1, 1, 8363
  .half 51913, 56679, 32767, 2, 27762, 65535, 7160, 1
  .half 65534, 35436, 1823, 64900, 34299, 32768, 65534, 32768
  .half 0, 32767, 32767, 21600, 32767, 0, 21602, 2
  .half 62827, 0, 32767, 32768, 65535, 5277, 32768, 32767
  .half 36344, 2, 44908, 27619, 33185, 38928, 27133, 2
  .half 65534, 37595, 23212, 2, 32767, 61286, 1, 62079
  .half 1, 65534, 65534, 27651, 2, 0, 0, 9281
  .half 53951, 23044, 0, 0, 65535, 40489, 32767, 1
  .half 2, 59240, 32768, 42460, 0, 27860, 1, 29451
  .half 1, 2, 32768, 0, 0, 10975, 13015, 59578
  .half 32768, 0, 63879, 23139, 1, 1, 36005, 32767
  .half 1, 16049, 1, 34365, 65535, 65534, 38775, 54528
  .half 25175, 64066, 0, 65534, 1, 65534, 32768, 1
  .half 14765, 56940, 20424, 25681, 51611, 65534, 48403, 29681
  .half 32768, 55519, 65535, 45000, 24933, 1, 32767, 32768
  .half 0, 0, 0, 2, 32767, 1, 1, 0
  .half 2, 12530, 15729, 62014, 2, 32767, 0, 0
  .half 31288, 1, 65535, 34224, 57329, 21256, 19806, 30279
  .half 32768, 32767, 32767, 2, 2, 65535, 13530, 32768
  .half 23059, 1, 1, 43884, 0, 1, 7321, 65535
  .half 61821, 1185, 58421, 15493, 0, 32767, 6637, 49156
  .half 1, 42560, 32767, 32767, 41025, 2, 50041, 27098
  .half 32768, 32768, 3566, 1, 0, 65534, 32768, 0
  .half 9564, 32767, 35050, 2, 1, 65534, 1, 5673
  .half 35951, 1, 25996, 33232, 59494, 10975, 32767, 40539
  .align 6
value_table_23:
  .half 0, 15737, 32768, 32767, 28473, 0, 32767, 0
  .half 32768, 61225, 2572, 65535, 32016, 24282, 21945, 32768
  .half 32767, 55786, 16719, 0, 1, 65535, 65535, 32768
  .half 1, 21099, 30730, 32767, 2, 32767, 32767, 26607
  .half 65534, 1, 20711, 2, 32767, 0, 47575, 32767
  .half 65535, 2, 1, 65534, 65534, 59809, 65535, 65534
  .half 65535, 45864, 62881, 65534, 1, 0, 32768, 1
  .half 47632, 29227, 6301, 32767, 1, 32767, 32768, 63317
  .half 32768, 32767, 65534, 61000, 16470, 13937, 1, 65534
  .half 31289, 0, 61409, 46140, 32767, 61290, 32768, 32767
  .half 32767, 1, 6071, 0, 62539, 22861, 27471, 56618
  .half 0, 1, 32768, 32767, 32767, 0, 1, 65535
  .half 20623, 65534, 1, 32767, 32767, 1, 32768, 6743
  .half 32767, 0, 32767, 0, 2, 42209, 0, 11762
  .half 0, 32767, 24332, 6973, 50437, 42842, 14004, 32768
  .half 32768, 37297, 42408, 65089, 2, 65534, 0, 1
  .half 32768, 1, 2, 65534, 65534, 65535, 2, 1
  .half 54929, 0, 65535, 35260, 34333, 65534, 53701, 62738
  .half 25447, 42981, 65535, 0, 65534, 65534, 65534, 21049
  .half 65535, 65535, 45802, 15026, 24710, 1, 2, 41027
  .half 2, 5144, 54202, 0, 2, 15502, 65534, 7014
  .half 23805, 32768, 49811, 8889, 32768, 20155, 2, 0
  .half 53783, 32768, 18004, 59094, 65535, 0, 38981, 33625
  .half 54178, 32767, 65535, 1, 62372, 0, 32767, 0
  .half 35726, 47962, 0, 60832, 64045, 0, 2, 32767
  .half 20666, 32767, 44034, 32767, 32767, 0, 0, 0
  .half 7106, 295, 1, 32767, 65534, 65534, 65534, 4455
  .half 65535, 13932, 2, 32767, 1, 19439, 39333, 53195
  .half 48897, 32768, 65534, 65535, 65534, 2, 37690, 65535
  .half 65534, 33996, 65534, 59591, 32767, 39872, 1, 1
  .half 1, 16370, 260, 32768, 65535, 0, 10575, 57802
  .half 32767, 2, 525, 32768, 0, 1144, 1, 0
  .align 6
index_table_24:
  .word 65536, 65538, 65532, 65536, 65538, 65536, 65532, 65534
  .word 65532, 65536, 65538
  .align 6
index_table_25:
  .byte 126, 130, 128, 124, 124, 128, 124, 130
  .byte 130, 130, 126
  .align 6
index_table_26:
  .half 32768, 32766, 32768, 32764, 32768, 32764, 32764, 32766
  .half 32766, 32766, 32770
  .align 6
value_table_27:
  .half 32768, 31251, 2, 63988, 0, 43422, 1, 1832
  .half 1, 32768, 49046, 32767, 1, 57829, 1, 32768
  .align 6
value_table_28:
  .byte 205, 72, 159, 254, 129, 225, 0, 231
  .byte 127, 1, 2, 128, 0, 217, 2, 254
  .byte 180, 149, 254, 1, 255, 9, 128, 0
  .byte 171, 1, 254, 36, 0, 2, 254, 1
  .byte 233, 83, 2, 254, 128, 248, 67, 95
  .byte 255, 234, 182, 150, 128, 127, 1, 127
  .byte 128, 127, 127, 254, 128, 127, 0, 232
  .byte 2, 254, 84, 255, 132, 1, 2, 158
  .byte 254, 128, 176, 22, 243, 1, 2, 1
  .byte 18, 127, 116, 75, 48, 255, 127, 255
  .byte 157, 204, 237, 255, 61, 63, 1, 157
  .byte 0, 254, 176, 254, 209, 97, 60, 128
  .byte 136, 0, 21, 254, 254, 1, 232, 127
  .byte 2, 0, 254, 128, 164, 127, 39, 2
  .byte 253, 2, 0, 23, 254, 2, 2, 2
  .byte 60, 2, 250, 230, 254, 128, 118, 106
  .byte 47, 255, 1, 1, 199, 119, 2, 127
  .byte 128, 254, 127, 15, 230, 255, 254, 121
  .byte 212, 0, 254, 254, 2, 254, 255, 1
  .byte 0, 155, 1, 165, 209, 2, 2, 128
  .byte 1, 1, 127, 225, 127, 73, 23, 251
  .byte 127, 126, 182, 128, 135, 1, 0, 227
  .byte 127, 2, 0, 255, 255, 2, 254, 127
  .byte 35, 2, 128, 198, 121, 127, 0, 255
  .byte 253, 221, 255, 255, 29, 0, 8, 0
  .byte 254, 37, 171, 254, 2, 1, 14, 63
  .byte 255, 115, 0, 164, 10, 254, 1, 2
  .byte 255, 127, 97, 238, 1, 1, 255, 127
  .byte 0, 1, 254, 167, 2, 36, 127, 254
  .byte 0, 127, 128, 127, 2, 57, 190, 250
  .byte 2, 1, 2, 1, 91, 1, 183, 0
  .byte 255, 132, 137, 34, 105, 170, 1, 2
  .byte 254, 128, 162, 132, 1, 255, 255, 1
  .byte 84, 2, 254, 127, 127, 0, 27, 128
  .byte 254, 2, 1, 101, 255, 242, 0, 1
  .byte 0, 2, 254, 238, 1, 254, 0, 168
  .byte 209, 0, 1, 255, 201, 160, 255, 176
  .byte 254, 2, 255, 199, 135, 1, 2, 254
  .byte 241, 72, 128, 255, 254, 193, 211, 220
  .byte 1, 127, 93, 1, 2, 1, 127, 128
  .byte 1, 1, 254, 248, 39, 229, 1, 60
  .byte 127, 128, 254, 2, 1, 188, 103, 128
  .byte 1, 127, 1, 0, 144, 0, 234, 240
  .byte 127, 2, 2, 127, 127, 128, 21, 241
  .byte 11, 24, 108, 33, 1, 2, 254, 128
  .byte 127, 81, 10, 0, 4, 254, 0, 127
  .byte 0, 128, 128, 140, 128, 128, 1, 36
  .byte 2, 255, 28, 64, 254, 255, 2, 127
  .byte 1, 127, 2, 255, 84, 7, 255, 0
  .byte 2, 250, 115, 73, 148, 196, 2, 129
  .byte 2, 152, 127, 1, 1, 254, 2, 59
  .byte 2, 86, 130, 127, 145, 131, 45, 255
  .byte 127, 127, 90, 127, 254, 128, 255, 62
  .byte 150, 2, 140, 255, 127, 1, 127, 255
  .byte 127, 115, 254, 255, 255, 223, 254, 127
  .byte 228, 128, 127, 36, 40, 238, 95, 254
  .byte 1, 255, 128, 191, 128, 101, 50, 128
  .byte 2, 51, 69, 1, 57, 43, 128, 2
  .byte 3, 2, 254, 81, 203, 254, 2, 128
  .byte 172, 0, 7, 206, 1, 255, 199, 254
  .byte 0, 162, 127, 35, 107, 1, 27, 25
  .byte 83, 128, 39, 104, 127, 2, 254, 127
  .byte 0, 0, 255, 171, 200, 254, 69, 255
  .byte 0, 155, 127, 128, 89, 97, 1, 255
  .align 6
value_table_29:
  .byte 127, 255, 2, 255, 6, 1, 138, 12
  .byte 128, 196, 0, 246, 127, 128, 0, 128
  .byte 9, 240, 128, 2, 55, 0, 2, 255
  .byte 8, 254, 187, 127, 2, 1, 254, 254
  .byte 2, 34, 247, 1, 255, 252, 1, 254
  .byte 255, 255, 198, 255, 128, 255, 128, 46
  .byte 0, 127, 127, 128, 254, 127, 237, 1
  .byte 128, 254, 2, 127, 2, 1, 1, 176
  .align 6
index_table_30:
  .byte 128, 126, 128, 127, 127, 127, 129, 129
  .byte 129, 126, 127, 129, 129, 126, 127, 126
  .byte 126, 127, 127, 127, 128, 129, 127, 127
  .align 6
index_table_31:
  .word 2147549183, 2147549184, 2147549182, 2147549185, 2147549185, 2147549185, 2147549182, 2147549183
  .word 2147549185, 2147614719, 2147549183, 2147549185, 2147549182, 2147549182, 2147549182, 2147549184
  .word 2147549183, 2147549182, 2147549183, 2147549184, 2147549182, 2147549183, 2147549185, 2147549183
  .align 6
value_table_32:
  .byte 13, 21, 254, 127, 0, 91, 199, 2
  .byte 211, 56, 255, 0, 68, 2, 215, 14
  .byte 23, 233, 197, 254, 146, 0, 123, 127
  .byte 2, 34, 0, 1, 80, 1, 73, 187
  .byte 81, 213, 52, 251, 103, 128, 171, 29
  .byte 136, 1, 8, 70, 221, 128, 1, 2
  .byte 1, 128, 2, 244, 127, 254, 128, 133
  .byte 233, 12, 127, 2, 6, 17, 165, 0
  .align 6
index_table_33:
  .half 32769, 32767, 32769, 32769, 32768, 32767, 32768, 32766
  .half 32766, 32766, 32769, 32769, 32766, 32766, 32766, 32769
  .half 32766, 32769, 32768, 32769, 32769, 32766, 32767, 32767
  .align 6
index_table_34:
  .half 26512, 7217, 20526, 46301, 14512, 1603, 42983, 36665
  .half 61622, 1702, 4608, 34671, 22247, 34009, 16854, 14625
  .half 51507, 32852, 10929, 54088, 24201, 20862, 47382, 56419
  .align 6
index_table_35:
  .dword 18446744073708608694, 18446744073708620891, 18446744073708516578, 18446744073708572809, 18446744073708524183, 18446744073708549184, 18446744073708513068, 18446744073708519909
  .dword 18446744073708570073, 18446744073708618154, 18446744073708501192, 18446744073708517600, 18446744073708501046, 18446744073708606031, 18446744073708539688, 18446744073708624737
  .dword 18446744073708551027, 18446744073708505727, 18446744073708554582, 18446744073708533807, 18446744073708543479, 18446744073708578600, 18446744073708628904, 18446744073708501815
  .align 6
index_table_36:
  .dword 123852, 29870, 70310, 89366, 59587, 39548, 43236, 79029
  .dword 108352, 51053, 73848, 124009, 66928, 41667, 110173, 123914
  .dword 35280, 431, 91360, 62086, 79332, 46115, 107807, 54674
  .align 6
value_table_37:
  .byte 1, 128, 1, 226, 2, 222, 1, 0
  .byte 102, 255, 158, 254, 109, 214, 128, 231
  .byte 151, 127, 70, 42, 228, 162, 254, 254
  .byte 128, 1, 1, 28, 130, 0, 0, 0
  .byte 169, 160, 0, 178, 92, 203, 81, 47
  .byte 209, 254, 128, 254, 127, 127, 254, 128
  .byte 0, 158, 255, 183, 255, 255, 201, 255
  .byte 126, 255, 150, 2, 254, 184, 255, 165
  .align 6
index_table_38:
  .word 65534, 65535, 65534, 65536, 65536, 65535, 65534, 65537
  .word 65537, 65537, 65536, 65534, 65537, 65535, 65534, 65537
  .word 65536, 65535, 65537, 65536, 65537, 65537, 65537, 65536
  .align 6
value_table_39:
  .byte 255, 1, 128, 254, 0, 83, 138, 46
  .byte 254, 254, 128, 255, 198, 85, 127, 254
  .byte 0, 0, 56, 0, 190, 1, 127, 255
  .byte 255, 2, 255, 216, 40, 255, 1, 192
  .byte 8, 254, 128, 127, 254, 79, 2, 1
  .byte 2, 2, 128, 99, 0, 12, 92, 128
  .byte 128, 254, 105, 193, 254, 45, 1, 96
  .byte 199, 254, 1, 127, 1, 127, 127, 254
  .align 6
index_table_40:
  .half 38692, 36139, 57772, 6539, 27273, 41580, 49427, 36708
  .half 60014, 49906, 63660, 37061, 51290, 37982, 54458, 47990
  .half 32197, 7906, 28059, 47689, 60017, 11094, 45147, 39467
  .align 6
index_table_41:
  .half 34987, 31950, 63296, 61269, 27808, 45959, 28792, 2887
  .half 12506, 19283, 21538, 21863, 13179, 52887, 24442, 28709
  .half 7602, 11685, 30053, 18167, 21429, 38687, 8045, 9322
  .align 6
index_table_42:
  .word 99672, 65753, 43301, 2401, 128335, 35367, 55767, 5539
  .word 95573, 119992, 46937, 88158, 29745, 97040, 106876, 9195
  .word 9223, 6231, 8579, 62149, 117765, 61540, 27971, 43404
  .align 6
value_table_43:
  .byte 211, 254, 246, 204, 182, 1, 0, 255
  .byte 255, 66, 2, 112, 251, 254, 251, 254
  .byte 254, 2, 117, 136, 250, 2, 120, 128
  .byte 254, 2, 222, 69, 128, 254, 52, 15
  .byte 0, 128, 1, 0, 170, 127, 128, 254
  .byte 128, 127, 127, 163, 128, 81, 128, 0
  .byte 127, 254, 114, 2, 183, 255, 1, 45
  .byte 88, 120, 1, 255, 255, 255, 233, 2
  .byte 255, 254, 111, 127, 222, 254, 236, 127
  .byte 1, 254, 1, 167, 255, 0, 165, 128
  .byte 254, 254, 255, 55, 0, 255, 1, 174
  .byte 128, 128, 255, 1, 198, 2, 2, 54
  .byte 111, 1, 0, 128, 0, 254, 168, 104
  .byte 255, 16, 64, 232, 255, 254, 1, 38
  .byte 202, 255, 254, 81, 116, 7, 128, 2
  .byte 0, 83, 38, 234, 145, 255, 0, 254
  .align 6
value_table_44:
  .byte 2, 128, 0, 37, 152, 0, 0, 127
  .byte 1, 170, 254, 128, 19, 127, 2, 163
  .byte 128, 2, 15, 60, 255, 68, 1, 1
  .byte 0, 0, 222, 128, 159, 2, 255, 169
  .byte 0, 254, 127, 128, 127, 16, 128, 128
  .byte 0, 59, 255, 255, 141, 127, 0, 1
  .byte 254, 127, 127, 255, 254, 2, 9, 0
  .byte 139, 2, 31, 128, 254, 254, 128, 103
  .byte 2, 255, 226, 254, 255, 255, 0, 128
  .byte 1, 2, 1, 8, 1, 245, 68, 2
  .byte 2, 209, 3, 128, 254, 127, 23, 255
  .byte 128, 24, 254, 1, 20, 55, 128, 78
  .byte 162, 42, 2, 111, 255, 128, 255, 2
  .byte 0, 254, 160, 1, 2, 2, 254, 127
  .byte 254, 193, 77, 0, 127, 127, 127, 93
  .byte 166, 254, 160, 253, 255, 255, 254, 130
  .align 6
value_table_45:
  .byte 255, 25, 2, 2, 128, 2, 254, 0
  .byte 46, 226, 1, 2, 73, 0, 234, 165
  .byte 0, 0, 191, 0, 127, 1, 193, 128
  .byte 0, 131, 45, 127, 13, 244, 227, 155
  .byte 2, 95, 14, 128, 255, 127, 127, 212
  .byte 80, 2, 211, 128, 255, 127, 1, 50
  .byte 127, 127, 129, 3, 128, 2, 2, 255
  .byte 128, 128, 1, 128, 190, 104, 128, 128
  .byte 171, 110, 59, 127, 213, 187, 128, 127
  .byte 255, 172, 128, 218, 1, 127, 247, 4
  .byte 199, 245, 1, 189, 255, 2, 128, 0
  .byte 0, 147, 72, 220, 128, 255, 246, 219
  .byte 1, 255, 1, 139, 127, 106, 128, 53
  .byte 0, 255, 255, 0, 255, 204, 2, 1
  .byte 254, 159, 2, 127, 128, 1, 206, 174
  .byte 2, 43, 127, 3, 5, 127, 188, 2
  .align 6
value_table_46:
  .byte 119, 12, 255, 245, 232, 96, 127, 254
  .byte 128, 255, 128, 254, 255, 185, 231, 127
  .byte 2, 254, 155, 108, 127, 247, 128, 254
  .byte 45, 1, 114, 128, 1, 255, 175, 78
  .byte 0, 255, 115, 40, 34, 116, 2, 250
  .byte 33, 254, 2, 128, 127, 179, 226, 164
  .byte 217, 2, 127, 57, 2, 197, 0, 112
  .byte 254, 255, 254, 218, 174, 255, 18, 84
  .byte 128, 86, 47, 255, 24, 128, 107, 255
  .byte 255, 254, 127, 22, 255, 128, 2, 127
  .byte 255, 254, 0, 255, 1, 128, 92, 128
  .byte 76, 255, 108, 255, 255, 46, 2, 254
  .byte 52, 127, 253, 2, 167, 128, 2, 254
  .byte 2, 255, 2, 128, 2, 219, 2, 127
  .byte 77, 1, 128, 1, 127, 128, 254, 2
  .byte 0, 128, 2, 127, 2, 203, 1, 60
  .align 6
index_table_47:
  .byte 125, 14, 132, 82, 93, 143, 142, 240
  .byte 207, 88, 0, 118, 154, 250, 129, 20
  .byte 204, 96, 91, 197, 251, 58, 172, 130
  .byte 96, 128, 114, 160, 11, 48, 123, 107
  .byte 170, 113, 51, 73, 34, 132, 96, 118
  .byte 250, 212, 60, 159, 130, 201, 24, 38
  .byte 62, 101, 244, 162, 26, 95, 8, 233
  .byte 108, 85, 215, 40, 147, 159, 111, 66
  .byte 160, 177, 97, 17, 137, 55, 147, 250
  .byte 253, 185, 21, 187, 103, 167, 248, 164
  .byte 212, 9, 34, 226, 171, 43, 43, 184
  .byte 74, 152, 46, 51, 92, 214, 109, 13
  .byte 216, 212, 176, 194, 110, 32, 124, 227
  .byte 145, 140, 194, 160, 192, 131, 16, 251
  .byte 130, 207, 190, 146, 19, 178, 164, 90
  .byte 176, 46, 168, 200, 165, 148, 161, 70
  .align 6
index_table_48:
  .dword 37350, 41504, 130264, 109917, 96736, 95564, 129967, 8495
  .dword 108507, 4180, 82482, 115573, 74046, 23081, 76361, 46348
  .dword 57502, 25806, 38515, 86767, 75716, 9292, 92826, 101889
  .dword 120242, 116838, 78342, 115531, 93380, 119505, 119605, 50792
  .dword 102852, 76811, 18687, 103700, 130894, 74747, 47137, 57431
  .dword 12867, 28192, 89123, 48516, 126470, 105080, 5860, 34337
  .dword 124932, 47354, 38430, 65202, 44033, 99613, 23298, 123519
  .dword 99103, 115846, 42633, 58426, 47140, 920, 36739, 90748
  .align 6
index_table_49:
  .byte 124
  .align 6
index_table_50:
  .byte 56
  .align 6
index_table_51:
  .half 1760, 18398, 28618, 26970, 50428, 17304, 43512
  .align 6
index_table_52:
  .word 2147515776, 2147537924, 2147522828, 2147531990, 2147533788, 2147558490, 2147538316
  .align 6
index_table_53:
  .half 36726, 15152, 25936, 28508, 9462, 3214, 20498
  .align 6
index_table_54:
  .word 15618, 110614, 43768, 120884, 4744, 21012, 109274
  .align 6
index_table_55:
  .byte 186, 176, 94, 250, 40, 30, 228
  .align 6
index_table_56:
  .word 65536, 65536, 65536, 65538, 65538, 65536, 65534
  .align 6
value_table_57:
  .half 32768, 2, 33189, 11097, 65535, 41904, 32768, 1666
  .half 44193, 48401, 49483, 65534, 32768, 65535, 65535, 65534
  .half 1, 32767, 100, 1908, 1, 54966, 26308, 0
  .half 25317, 2, 1, 65534, 48493, 1, 1, 27081
  .align 6
index_table_58:
  .half 17356, 64498, 22900, 63596, 42198, 4002, 572, 57290
  .half 25130, 20552, 2934, 32718, 55440, 31916, 63300, 59048
  .half 59380, 6184, 33732, 27744, 21924, 59526, 8020, 35656
  .half 49314, 24054, 55218, 59622, 17926, 15864, 24186, 56502
  .align 6
index_table_59:
  .dword 129380, 128742, 58524, 110122, 103992, 109264, 38438, 129518
  .dword 54594, 72532, 109446, 107088, 47120, 108426, 56938, 95430
  .dword 44464, 63492, 27934, 102616, 121118, 38230, 115100, 43454
  .dword 46110, 108304, 96746, 118272, 42746, 67508, 106482, 119960
  .align 6
index_table_60:
  .dword 65536, 65536, 65538, 65538, 65538, 65534, 65532, 65532
  .dword 65538, 65534, 65534, 65534, 65534, 65536, 65532, 65534
  .dword 65536, 65534, 65534, 65538, 65534, 65532, 65536, 65538
  .dword 131070, 65534, 65538, 65532, 65538, 65538, 65532, 65536
  .align 6
index_table_61:
  .half 59460, 63922, 12886, 54400, 19734, 3928, 61604, 18180
  .half 65226, 59230, 16262, 25408, 37598, 7898, 40510, 62676
  .half 31906, 41290, 39246, 55746, 10790, 39140, 11582, 624
  .half 49120, 43660, 43578, 50068, 48198, 2770, 63872, 2534
  .align 6
index_table_62:
  .byte 130, 126, 130, 128, 126, 130, 124, 124
  .byte 128, 130, 126, 124, 126, 124, 130, 128
  .byte 124, 128, 124, 126, 128, 130, 124, 126
  .byte 130, 128, 128, 124, 128, 130, 128, 130
  .align 6
index_table_63:
  .word 76152
  .align 6
value_table_64:
  .dword 2, 1189452555484403608, 18446744073709551615, 9223372036854775808, 9223372036854775807, 17918276386839599471, 1, 18446744073709551614
  .align 6
index_table_65:
  .half 32776
  .align 6
index_table_66:
  .byte 40
  .align 6
value_table_67:
  .dword 9223372036854775807, 18446744073709551615, 2, 18446744073709551615, 2, 9223372036854775807, 18446744073709551615, 9223372036854775808
  .align 6
index_table_68:
  .byte 136
  .align 6
value_table_69:
  .dword 8423373272550896150, 11908620019393593380, 9223372036854775808, 9223372036854775807, 10153261770058782698, 1, 11755891366483989646, 24384235209060018
  .align 6
index_table_70:
  .dword 6204
  .align 6
index_table_71:
  .word 64163, 34038, 51910, 51904, 6970, 30983, 3788, 28173
  .word 100685, 95067, 31042, 87397, 66595, 3385, 56311, 45408
  .word 58442, 65043, 79384, 128460, 6298, 7398, 82503, 62070
  .word 4792
  .align 6
index_table_72:
  .dword 65536, 65535, 65537, 65535, 65534, 65536, 65535, 65535
  .dword 65536, 65534, 65534, 65534, 65536, 65536, 65534, 65536
  .dword 65537, 65535, 65535, 65534, 65536, 65534, 65535, 65536
  .dword 65537
  .align 6
index_table_73:
  .half 30259, 51066, 53661, 50865, 40314, 10080, 59908, 42471
  .half 26565, 22271, 65467, 10358, 13300, 3560, 26741, 25332
  .half 3436, 9483, 14098, 1933, 5824, 64785, 52528, 17374
  .half 48453
  .align 6
index_table_74:
  .byte 45, 80, 250, 127, 77, 173, 118, 235
  .byte 166, 149, 122, 145, 170, 66, 216, 248
  .byte 126, 157, 233, 249, 111, 231, 1, 67
  .byte 116
  .align 6
value_table_75:
  .half 65535, 63559, 32767, 0, 34711, 0, 22963, 0
  .align 6
index_table_76:
  .word 35260
  .align 6
index_table_77:
  .word 72548
  .align 6
index_table_78:
  .word 20356
  .align 6
index_table_79:
  .dword 52690
  .align 6
index_table_80:
  .byte 128
  .align 6
index_table_81:
  .word 130340
  .align 6
index_table_82:
  .byte 130
  .align 6
value_table_83:
  .half 32768, 16136, 32768, 65535, 2, 59204, 46000, 0
  .align 6
index_table_84:
  .word 49372
  .align 6
index_table_85:
  .half 44686
  .align 6
index_table_86:
  .byte 16
  .align 6
index_table_87:
  .dword 60086
  .align 6
index_table_88:
  .dword 124124
  .align 6
index_table_89:
  .dword 18446744073708631640
  .align 6
index_table_90:
  .half 38734
  .align 6
index_table_91:
  .word 123582
  .align 6
index_table_92:
  .half 32768
  .align 6
index_table_93:
  .dword 18446744073708833720
  .align 6
index_table_94:
  .dword 108428
  .align 6
index_table_95:
  .word 65536
  .align 6
index_table_96:
  .half 32760, 32768, 32760, 32760, 32752, 32776, 32776, 32768
  .half 32776, 32760, 32776, 32776, 32768, 32752, 32776, 32768
  .half 32768, 32776, 32768, 32776, 32768, 32760
  .align 6
index_table_97:
  .half 16936, 33968, 1136, 65528, 1720, 21048, 56448, 6352
  .half 49200, 1504, 21488, 23872, 13784, 36136, 58328, 41880
  .half 5016, 10584, 50712, 14696, 4576, 40968
  .align 6
index_table_98:
  .half 29715
  .align 6
value_table_99:
  .byte 2, 2, 254, 2, 215, 254, 128, 1
  .byte 255, 128, 2, 70, 165, 0, 255, 47
  .byte 128, 13, 127, 84, 0, 169, 254, 103
  .byte 254, 127, 147, 128, 1, 0, 12, 0
  .byte 198, 217, 0, 0, 128, 2, 128, 121
  .byte 254, 1, 128, 248, 128, 127, 127, 0
  .byte 255, 255, 128, 2, 127, 0, 254, 1
  .byte 2, 254, 128, 255, 235, 23, 254, 127
  .byte 255, 188, 56, 0, 166, 221, 254, 33
  .byte 213, 255, 127, 1, 254, 92, 36, 127
  .byte 255, 226, 127, 2, 30, 2, 104, 255
  .byte 254, 16, 234, 154, 128, 255, 0, 255
  .byte 254, 127, 162, 255, 128, 73, 0, 182
  .byte 64, 90, 82, 221, 255, 155, 128, 2
  .byte 145, 103, 102, 41, 255, 150, 12, 127
  .byte 255, 198, 151, 254, 43, 128, 1, 229
  .byte 128, 213, 2, 255, 0, 2, 127, 255
  .byte 218, 114, 30, 0, 1, 127, 75, 2
  .byte 223, 2, 128, 1, 255, 0, 255, 255
  .byte 1, 127, 31, 128, 244, 1, 254, 2
  .byte 161, 2, 254, 0, 102, 255, 128, 252
  .byte 128, 135, 50, 128, 0, 218, 255, 30
  .byte 254, 254, 148, 6, 101, 254, 223, 254
  .byte 255, 0, 254, 1, 0, 161, 0, 132
  .byte 229, 166, 128, 127, 2, 22, 25, 255
  .byte 2, 254, 37, 255, 19, 133, 2, 66
  .byte 127, 255, 2, 254, 0, 128, 255, 128
  .byte 241, 46, 110, 45, 127, 255, 2, 9
  .byte 128, 255, 147, 88, 1, 1, 1, 111
  .byte 13, 17, 2, 0, 254, 55, 118, 127
  .byte 160, 200, 76, 174, 170, 254, 224, 128
  .byte 186, 0, 232, 254, 172, 2, 128, 2
  .align 6
index_table_100:
  .dword 78834, 57574, 28044, 72574, 44240, 29204, 122056, 68474
  .dword 89186, 116458, 17066, 14934, 59028, 52844, 120846, 121368
  .align 6
value_table_101:
  .half 43609, 65534, 0, 32767, 65535, 22325, 65535, 56129
  .half 46361, 32768, 12363, 65534, 65534, 23903, 65534, 65535
  .align 6
index_table_102:
  .dword 65532
  .align 6
index_table_103:
  .word 126120
  .align 6
index_table_104:
  .word 115932
  .align 6
value_table_105:
  .dword 9223372036854775807, 18446744073709551615, 9223372036854775807, 18446744073709551615, 18446744073709551614, 1031662977078096741, 2, 9223372036854775807
  .align 6
index_table_106:
  .dword 18446744073708987352, 18446744073708919312, 18446744073709014360, 18446744073708984008, 18446744073708889912, 18446744073708889080, 18446744073708998408, 18446744073708921808
  .align 6
index_table_107:
  .dword 19096, 13024, 42976, 56872, 113904, 81952, 82584, 50784
  .align 6
index_table_108:
  .dword 39624, 55616, 15968, 100296, 41680, 59744, 50472, 37896
  .align 6
index_table_109:
  .word 65528, 65544, 65528, 65536, 65520, 65544, 65536, 65528
  .align 6
value_table_110:
  .byte 128, 92, 255, 1, 59, 127, 0, 128
  .byte 1, 254, 156, 49, 188, 123, 127, 1
  .byte 128, 254, 2, 155, 128, 128, 1, 254
  .byte 1, 2, 242, 1, 52, 250, 128, 250
  .byte 181, 255, 185, 0, 128, 2, 0, 127
  .byte 255, 127, 2, 1, 178, 22, 225, 254
  .byte 14, 255, 67, 2, 1, 104, 0, 127
  .byte 149, 127, 0, 1, 2, 254, 255, 2
  .byte 176, 127, 127, 118, 94, 127, 1, 254
  .byte 0, 255, 127, 1, 0, 127, 128, 1
  .byte 255, 2, 1, 254, 254, 182, 2, 108
  .byte 1, 2, 0, 81, 127, 3, 239, 2
  .byte 254, 73, 128, 255, 86, 0, 146, 254
  .byte 162, 127, 0, 127, 127, 127, 255, 124
  .byte 59, 254, 178, 161, 2, 2, 128, 2
  .byte 228, 255, 127, 54, 255, 1, 0, 61
  .byte 70, 44, 255, 128, 2, 32, 214, 214
  .byte 1, 254, 255, 255, 2, 90, 0, 1
  .byte 2, 181, 1, 239, 128, 128, 128, 127
  .byte 127, 178, 2, 193, 73, 35, 127, 149
  .byte 127, 127, 210, 1, 113, 223, 127, 0
  .byte 2, 241, 127, 127, 1, 251, 255, 128
  .byte 143, 255, 127, 127, 2, 166, 2, 128
  .byte 211, 254, 2, 62, 128, 167, 0, 231
  .byte 144, 0, 0, 128, 144, 164, 226, 255
  .byte 0, 0, 225, 252, 255, 96, 225, 1
  .byte 136, 145, 192, 252, 0, 254, 254, 200
  .byte 128, 128, 254, 152, 69, 2, 2, 162
  .byte 213, 128, 254, 13, 1, 254, 255, 128
  .byte 195, 127, 1, 222, 1, 255, 161, 254
  .byte 127, 254, 129, 127, 255, 201, 206, 128
  .byte 127, 78, 2, 120, 0, 128, 128, 255
  .byte 117, 1, 0, 1, 127, 187, 220, 255
  .byte 142, 128, 144, 6, 191, 128, 0, 128
  .byte 1, 60, 0, 0, 255, 127, 0, 213
  .byte 1, 126, 124, 128, 127, 1, 1, 7
  .byte 1, 0, 254, 255, 1, 1, 232, 177
  .byte 1, 255, 247, 255, 254, 255, 254, 127
  .byte 180, 119, 2, 1, 1, 1, 255, 161
  .byte 254, 227, 103, 95, 255, 42, 128, 177
  .byte 127, 187, 250, 127, 164, 0, 171, 78
  .byte 254, 127, 224, 254, 127, 145, 128, 254
  .byte 2, 89, 2, 189, 255, 254, 254, 2
  .byte 2, 1, 38, 75, 184, 230, 0, 90
  .byte 217, 127, 0, 2, 67, 2, 126, 254
  .byte 255, 127, 67, 253, 2, 128, 191, 2
  .byte 0, 82, 255, 127, 150, 47, 166, 9
  .byte 36, 127, 220, 128, 252, 254, 127, 255
  .byte 121, 186, 128, 166, 255, 127, 215, 128
  .byte 254, 2, 0, 89, 0, 144, 1, 2
  .byte 151, 210, 212, 73, 254, 235, 0, 0
  .byte 0, 4, 1, 255, 128, 0, 254, 179
  .byte 2, 126, 1, 0, 205, 0, 255, 65
  .byte 45, 184, 0, 108, 127, 2, 255, 128
  .byte 255, 93, 142, 254, 128, 255, 127, 128
  .byte 127, 0, 2, 224, 254, 127, 254, 127
  .byte 254, 211, 30, 127, 155, 214, 2, 0
  .byte 254, 221, 137, 47, 255, 127, 2, 2
  .byte 211, 0, 13, 0, 169, 255, 254, 127
  .byte 255, 142, 48, 29, 100, 0, 2, 254
  .byte 254, 105, 255, 2, 0, 1, 1, 228
  .byte 202, 65, 2, 254, 104, 0, 1, 128
  .byte 134, 2, 127, 128, 47, 58, 3, 1
  .byte 2, 0, 114, 23, 55, 254, 82, 127
  .align 6
index_table_111:
  .dword 81445
  .align 6
value_table_112:
  .byte 108, 237, 254, 128, 0, 128, 2, 175
  .byte 128, 185, 1, 127, 2, 137, 128, 0
  .byte 209, 1, 255, 1, 128, 0, 127, 2
  .byte 2, 140, 0, 67, 209, 58, 130, 255
  .align 6
index_table_113:
  .byte 216
  .align 6
index_table_114:
  .byte 255
  .align 6
index_table_115:
  .dword 65535
  .align 6
index_table_116:
  .dword 41534
  .align 6
index_table_117:
  .word 131071
  .align 6
index_table_118:
  .byte 173
  .align 6
index_table_119:
  .half 32767
  .align 6
index_table_120:
  .byte 196
  .align 6
index_table_121:
  .word 2147549184
  .align 6
index_table_122:
  .byte 140
  .align 6
index_table_123:
  .word 66851, 11920, 50267, 87405, 114631, 64926, 37669, 128930
  .word 87884, 28464, 119365, 23560, 30191, 74213, 34750, 27676
  .word 89140, 73296, 49283, 13149, 119072, 54111, 20452, 90066
  .word 88785, 117173, 99948, 129066, 82314, 116134, 48649, 111017
  .align 6
value_table_124:
  .byte 1, 112, 0, 1, 40, 127, 0, 1
  .byte 1, 2, 120, 57, 254, 81, 72, 254
  .byte 127, 238, 0, 254, 21, 0, 0, 127
  .byte 254, 2, 247, 1, 254, 72, 20, 2
  .align 6
index_table_125:
  .byte 126, 126, 128, 127, 129, 128, 127, 128
  .byte 128, 129, 129, 126, 129, 129, 129, 129
  .byte 128, 127, 127, 128, 126, 126, 127, 129
  .byte 127, 127, 128, 127, 126, 128, 128, 129
  .align 6
index_table_126:
  .dword 96162, 22811, 40004, 82580, 108664, 47052, 38276, 75587
  .dword 126682, 97814, 83839, 118066, 5436, 118494, 94116, 95346
  .dword 35072, 40415, 6669, 89479, 91667, 68538, 124080, 82573
  .dword 11183, 29280, 72661, 113244, 74840, 122625, 129232, 73758
  .align 6
index_table_127:
  .word 89784, 45153, 122407, 18882, 32726, 59396, 105597, 32883
  .word 91310, 58115, 69515, 130495, 105412, 18513, 103904, 37384
  .word 80134, 14454, 108678, 62653, 55380, 113708, 119241, 44643
  .word 41435, 29101, 52791, 47029, 56770, 96540, 96544, 96477
  .align 6
value_table_128:
  .byte 81, 127, 1, 254, 127, 252, 219, 128
  .byte 58, 2, 197, 128, 1, 18, 23, 255
  .byte 170, 87, 128, 255, 255, 127, 2, 0
  .byte 1, 128, 20, 127, 2, 1, 1, 11
  .align 6
index_table_129:
  .word 38502, 43025, 119609, 79799, 89472, 73596, 52409, 35500
  .word 42581, 125502, 70321, 74998, 91827, 81536, 104383, 16115
  .word 127082, 14087, 72848, 79421, 50365, 130747, 54066, 64287
  .word 14189, 43872, 93027, 35282, 86160, 121804, 49699, 109015
  .align 6
index_table_130:
  .word 15876, 9903, 76899, 36336, 12793, 123701, 52752, 78774
  .word 63488, 102277, 59247, 28389, 14161, 69635, 126084, 107889
  .align 6
