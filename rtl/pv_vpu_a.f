rtl/pkg/pv_pkg.sv
rtl/issue/pv_issue_pkg.sv
rtl/alu/pv_alu_pkg.sv
rtl/mul/pv_mul_pkg.sv
rtl/fpu/pv_fpu_pkg.sv
rtl/lsu/pv_lsu_pkg.sv
rtl/perm/pv_perm_pkg.sv
rtl/if/pv_dispatch_if.sv
rtl/if/pv_enter_if.sv
rtl/if/pv_mdisp_if.sv
rtl/if/pv_fu_if.sv
rtl/if/pv_opreq_if.sv
rtl/if/pv_wb_if.sv
rtl/if/pv_cpl_if.sv
rtl/if/pv_ctl_if.sv
rtl/if/pv_issue_ctl_if.sv
rtl/if/pv_csr_if.sv
rtl/if/pv_vrf_rd_if.sv
rtl/if/pv_vrf_wr_if.sv
rtl/if/pv_mask_if.sv
rtl/if/pv_undo_if.sv
rtl/if/pv_err_if.sv
rtl/if/pv_memctl_if.sv
rtl/if/pv_xlate_if.sv
rtl/if/pv_mem_if.sv
rtl/if/pv_sdrain_if.sv
rtl/common/pv_common_fifo.sv
rtl/common/pv_common_secded_enc.sv
rtl/common/pv_common_secded_dec.sv
rtl/common/pv_common_ram_1r1w.sv
rtl/common/pv_common_ram_regs.sv
rtl/common/pv_common_walker.sv
rtl/common/pv_common_opreq.sv
rtl/common/pv_common_wbq.sv
rtl/issue/pv_issue_decode.sv
rtl/issue/pv_issue_legal.sv
rtl/issue/pv_issue_csr.sv
rtl/issue/pv_issue.sv
rtl/seq/pv_seq_rd.sv
rtl/seq/pv_seq_wr.sv
rtl/seq/pv_seq.sv
rtl/vrf/pv_vrf_bank.sv
rtl/vrf/pv_vrf.sv
rtl/vrf/pv_errlog.sv
rtl/alu/pv_alu_dec.sv
rtl/alu/pv_alu_spread.sv
rtl/alu/pv_alu_compact.sv
rtl/alu/pv_alu_lane.sv
rtl/alu/pv_alu.sv
rtl/mul/pv_mul_dec.sv
rtl/mul/pv_mul_lane.sv
rtl/mul/pv_div_lane.sv
rtl/mul/pv_div.sv
rtl/mul/pv_mul.sv
rtl/perm/pv_perm_dec.sv
rtl/perm/pv_perm_net.sv
rtl/perm/pv_perm_mask.sv
rtl/perm/pv_perm_red.sv
rtl/perm/pv_perm_fadd_core.sv
rtl/perm/pv_perm_fadd.sv
rtl/perm/pv_perm_fred.sv
rtl/perm/pv_perm.sv
rtl/fpu/pv_fpu_fma_core.sv
rtl/fpu/pv_fpu_fma.sv
rtl/fpu/pv_fpu_misc.sv
rtl/fpu/pv_fpu_cvt_unit.sv
rtl/fpu/pv_fpu_cvt.sv
rtl/fpu/pv_fpu_div_unpack.sv
rtl/fpu/pv_fpu_div_round.sv
rtl/fpu/pv_fpu_divsqrt.sv
rtl/fpu/pv_fpu_iter.sv
rtl/fpu/pv_fpu_rec7_table.sv
rtl/fpu/pv_fpu_rec7_unit.sv
rtl/fpu/pv_fpu_rec7.sv
rtl/fpu/pv_fpu_lane.sv
rtl/fpu/pv_fpu_dec.sv
rtl/fpu/pv_fpu_result.sv
rtl/fpu/pv_fpu.sv
rtl/lsu/pv_lsu_qfifo.sv
rtl/lsu/pv_lsu_piece.sv
rtl/lsu/pv_lsu_ldwb.sv
rtl/lsu/pv_lsu_stpk.sv
rtl/lsu/pv_lsu_mask.sv
rtl/lsu/pv_lsu_seg.sv
rtl/lsu/pv_lsu_seg_st.sv
rtl/lsu/pv_lsu_index.sv
rtl/lsu/pv_lsu_opreq.sv
rtl/lsu/pv_lsu_ldq.sv
rtl/lsu/pv_lsu_status.sv
rtl/lsu/pv_lsu_walk.sv
rtl/lsu/pv_lsu_agen.sv
rtl/lsu/pv_lsu_issue.sv
rtl/lsu/pv_lsu.sv
rtl/xlate/pv_xlate.sv
rtl/axi/pv_axi_ldbuf.sv
rtl/axi/pv_axi.sv
rtl/commit/pv_commit_undo.sv
rtl/commit/pv_commit_fence.sv
rtl/commit/pv_commit_scan.sv
rtl/commit/pv_commit_rsp.sv
rtl/commit/pv_commit_arch.sv
rtl/commit/pv_commit_end.sv
rtl/commit/pv_commit_slot.sv
rtl/commit/pv_commit_rq.sv
rtl/commit/pv_commit.sv
rtl/top/pv_vpu_a.sv
