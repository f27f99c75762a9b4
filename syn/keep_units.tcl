# Every instance in the top is a unit, and each stays a module of its own so
# that cells and paths can be read per unit.
setattr -mod -set keep_hierarchy 1 $::env(DESIGN_NAME)/c:u_* %M

# LARGE BLOCKS
# A flattened unit is mapped by ABC in one piece. The lanes and other large
# blocks are kept whole to bound the size of each ABC run, and a block kept
# whole is mapped once for all its identical instances.
setattr -mod -set keep_hierarchy 1 \
  pv_alu_lane* pv_mul_lane* pv_div_lane* pv_fpu_lane* pv_fpu_fma_core* \
  pv_fpu_divsqrt* pv_fpu_cvt* pv_perm_net* pv_perm_red* pv_perm_fred* pv_perm_fadd* \
  pv_perm_mask* pv_seq_rd* pv_seq_wr* pv_commit_scan* pv_commit_rsp* \
  pv_lsu_agen* pv_lsu_stpk* pv_lsu_ldwb* pv_vrf_bank* pv_axi_ldbuf*
