// Program generator and shared types of the sequencer testbench.
package tb_seq_pkg;
  import pv_pkg::*;

  localparam int NOPS = 3;
  localparam int MASK_STEP = 16;  // elements per beat of a masked walk

  // RANDOM NUMBERS
  // A private xorshift keeps programs identical across simulators.
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void rng_seed(input int unsigned seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'hBF58_476D_1CE4_E5B9);
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int unsigned rnd(input int unsigned n);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (n == 0) ? 0 : int'(rng_state % longint'(n));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // PROGRAM
  class tb_rd;
    bit [  NOPS-1:0]            en;
    bit [  NOPS-1:0][GRP_W-1:0] grp;
    bit [  NOPS-1:0]            last;
    bit                         mask_en;
    bit [ELEM_W-1:0]            mask_elem;
  endclass

  class tb_wr;
    bit [ GRP_W-1:0] grp;
    bit [DLEN_B-1:0] be;
    bit              last;
    int              dep;  // read that must be granted first, -1 for none
  endclass

  class tb_insn;
    int          index;
    fu_e         fu;
    vreg_range_t rd_vd;
    vreg_range_t rs_vd;
    vreg_range_t rs_vs1;
    vreg_range_t rs_vs2;
    bit          rs_v0;
    bit          trap_once;  // traps after completing, on its first run
    tb_rd        reads                                                  [$];
    tb_wr        writes                                                 [$];
  endclass

  // One dispatched copy of a program instruction.
  class tb_inst;
    int id;
    int slot;
    tb_insn insn;
    bit accepted;
    bit squashed;
    int rd_next;
    int wr_next;
    int rd_time[$];  // grant cycle of each read
    int wr_lat[$];  // extra cycles before each write may be requested
    int rsp_owed;  // granted reads whose data has not arrived
    int first_rd_time;
    int last_wr_time;
    int first_wr_time;
    int cpl_wait;
    bit done;
  endclass

  // REGISTER RANGES
  function automatic vreg_range_t mk_range(input int base, input int nregs);
    vreg_range_t range;
    range.en    = 1'b1;
    range.base  = 5'(base);
    range.nregs = 4'(nregs);
    return range;
  endfunction

  function automatic int range_groups(input vreg_range_t range);
    return range.en ? int'(range.nregs) * GROUPS_PER_REG : 0;
  endfunction

  function automatic bit overlaps(input vreg_range_t a, input vreg_range_t b);
    if (!a.en || !b.en) return 1'b0;
    return (int'(a.base) < int'(b.base) + int'(b.nregs)) &&
           (int'(b.base) < int'(a.base) + int'(a.nregs));
  endfunction

  function automatic bit holds_v0(input vreg_range_t range);
    return range.en && range.base == 0;
  endfunction

  function automatic int walk_grp(input vreg_range_t range, input int beat, input int beats);
    return int'(range.base) * GROUPS_PER_REG + (beat * range_groups(range)) / beats;
  endfunction

  // Base register aligned to nregs, drawn from a narrow pool half the time to
  // make hazards frequent.
  function automatic int pick_base(input int nregs);
    int slots;
    slots = 32 / nregs;
    if (chance(50)) return nregs * int'(rnd((slots > 2) ? slots / 2 : slots));
    return nregs * int'(rnd(slots));
  endfunction

  function automatic int pick_lmul();
    int pick;
    pick = int'(rnd(10));
    if (pick < 3) return 1;
    if (pick < 6) return 2;
    if (pick < 8) return 4;
    return 8;
  endfunction

  function automatic vreg_range_t pick_source(input int nregs, input vreg_range_t avoid);
    vreg_range_t range;
    for (int attempt = 0; attempt < 32; attempt++) begin
      range = mk_range(pick_base(nregs), nregs);
      if (!overlaps(range, avoid)) return range;
    end
    range.en = 1'b0;
    return range;
  endfunction

  function automatic bit [DLEN_B-1:0] pick_be();
    bit [DLEN_B-1:0] be;
    if (chance(70)) return '1;
    for (int b = 0; b < DLEN_B; b++) be[b] = chance(50);
    return be;
  endfunction

  // ELEMENT GROUP WALK
  // Beat j reads group j * G / n of every source and writes the matching
  // destination group. An old destination group is read once, before its
  // first write, so an instruction never reads back its own result.
  function automatic void build_walk(input tb_insn in, input bit mask_dst);
    int beats;
    beats = 1;
    if (!mask_dst) beats = (range_groups(in.rd_vd) > beats) ? range_groups(in.rd_vd) : beats;
    if (range_groups(in.rs_vs1) > beats) beats = range_groups(in.rs_vs1);
    if (range_groups(in.rs_vs2) > beats) beats = range_groups(in.rs_vs2);
    if (range_groups(in.rs_vd) > beats) beats = range_groups(in.rs_vd);
    for (int j = 0; j < beats; j++) begin
      tb_rd rd;
      tb_wr wr;
      int   k;
      rd = new;
      k  = 0;
      if (in.rs_vs1.en) begin
        rd.en[k]   = 1'b1;
        rd.grp[k]  = GRP_W'(walk_grp(in.rs_vs1, j, beats));
        rd.last[k] = (j == beats - 1) || walk_grp(in.rs_vs1, j + 1, beats) != int'(rd.grp[k]);
        k++;
      end
      if (in.rs_vs2.en) begin
        rd.en[k]   = 1'b1;
        rd.grp[k]  = GRP_W'(walk_grp(in.rs_vs2, j, beats));
        rd.last[k] = (j == beats - 1) || walk_grp(in.rs_vs2, j + 1, beats) != int'(rd.grp[k]);
        k++;
      end
      if (in.rs_vd.en && (j == 0 || walk_grp(
              in.rs_vd, j - 1, beats
          ) != walk_grp(
              in.rs_vd, j, beats
          ))) begin
        rd.en[k]   = 1'b1;
        rd.grp[k]  = GRP_W'(walk_grp(in.rs_vd, j, beats));
        rd.last[k] = 1'b1;
        k++;
      end
      if (in.rs_v0) begin
        rd.mask_en   = 1'b1;
        rd.mask_elem = ELEM_W'((j * MASK_STEP) % VLMAX_MAX);
      end
      if (rd.en != 0 || rd.mask_en) in.reads.push_back(rd);
      if (in.rd_vd.en) begin
        wr     = new;
        wr.dep = in.reads.size() - 1;
        if (mask_dst) begin
          wr.grp = GRP_W'(int'(in.rd_vd.base) * GROUPS_PER_REG);
          wr.last = (j == beats - 1);
          wr.be = '0;
          wr.be[j%DLEN_B] = 1'b1;
        end else begin
          wr.grp  = GRP_W'(walk_grp(in.rd_vd, j, beats));
          wr.last = (j == beats - 1) || walk_grp(in.rd_vd, j + 1, beats) != int'(wr.grp);
          wr.be   = pick_be();
        end
        in.writes.push_back(wr);
      end
    end
  endfunction

  // A permute that needs its whole source reads every group before writing.
  function automatic void build_gather(input tb_insn in);
    int groups;
    groups = range_groups(in.rs_vs2);
    for (int j = 0; j < groups; j++) begin
      tb_rd rd;
      rd         = new;
      rd.en[0]   = 1'b1;
      rd.grp[0]  = GRP_W'(int'(in.rs_vs2.base) * GROUPS_PER_REG + j);
      rd.last[0] = 1'b1;
      in.reads.push_back(rd);
    end
    for (int j = 0; j < range_groups(in.rd_vd); j++) begin
      tb_wr wr;
      wr      = new;
      wr.grp  = GRP_W'(int'(in.rd_vd.base) * GROUPS_PER_REG + j);
      wr.last = 1'b1;
      wr.be   = pick_be();
      wr.dep  = in.reads.size() - 1;
      in.writes.push_back(wr);
    end
  endfunction

  // RANDOM INSTRUCTIONS
  function automatic tb_insn gen_random(input int index);
    tb_insn in;
    int     pick;
    int     lmul;
    bit     mask_dst;
    bit     gather;
    in       = new;
    in.index = index;
    mask_dst = 1'b0;
    gather   = 1'b0;
    pick     = int'(rnd(100));
    if (pick < 30) in.fu = FU_ALU;
    else if (pick < 40) in.fu = FU_MUL;
    else if (pick < 50) in.fu = FU_FPU;
    else if (pick < 58) in.fu = FU_PERM;
    else if (pick < 80) in.fu = FU_LD;
    else if (pick < 97) in.fu = FU_ST;
    else in.fu = FU_NONE;
    lmul = pick_lmul();

    case (in.fu)
      FU_NONE: begin
        return in;
      end
      FU_LD: begin
        in.rd_vd = mk_range(pick_base(lmul), lmul);
        if (chance(25)) in.rs_vs2 = pick_source(lmul, in.rd_vd);
        if (chance(30) && !holds_v0(in.rd_vd)) in.rs_v0 = 1'b1;
        in.trap_once = chance(4);
      end
      FU_ST: begin
        in.rs_vd = mk_range(pick_base(lmul), lmul);
        if (chance(25)) in.rs_vs2 = mk_range(pick_base(lmul), lmul);
        if (chance(30)) in.rs_v0 = 1'b1;
      end
      default: begin
        pick = int'(rnd(100));
        if (pick < 15 && lmul <= 4) begin
          in.rd_vd  = mk_range(pick_base(2 * lmul), 2 * lmul);
          in.rs_vs2 = pick_source(lmul, in.rd_vd);
          if (chance(50)) in.rs_vs1 = pick_source(lmul, in.rd_vd);
        end else if (pick < 25 && lmul <= 4) begin
          in.rd_vd  = mk_range(pick_base(lmul), lmul);
          in.rs_vs2 = pick_source(2 * lmul, in.rd_vd);
        end else if (pick < 40) begin
          mask_dst  = 1'b1;
          in.rd_vd  = mk_range(chance(40) ? 0 : pick_base(1), 1);
          in.rs_vs2 = pick_source(lmul, in.rd_vd);
          if (chance(50)) in.rs_vs1 = pick_source(lmul, in.rd_vd);
        end else if (pick < 55 && in.fu == FU_PERM) begin
          gather    = 1'b1;
          in.rd_vd  = mk_range(pick_base(lmul), lmul);
          in.rs_vs2 = pick_source(lmul, in.rd_vd);
        end else begin
          in.rd_vd  = mk_range(pick_base(lmul), lmul);
          in.rs_vs2 = pick_source(lmul, in.rd_vd);
          if (chance(60)) in.rs_vs1 = pick_source(lmul, in.rd_vd);
          if (chance(25)) in.rs_vd = in.rd_vd;
        end
        if (!gather && chance(30) && !holds_v0(in.rd_vd)) in.rs_v0 = 1'b1;
      end
    endcase

    if (gather && in.rs_vs2.en) build_gather(in);
    else build_walk(in, mask_dst);
    return in;
  endfunction

  // DIRECTED INSTRUCTIONS
  function automatic tb_insn gen_fixed(input int index, input fu_e fu, input vreg_range_t rd_vd,
                                       input vreg_range_t rs_vd, input vreg_range_t rs_vs1,
                                       input vreg_range_t rs_vs2, input bit rs_v0,
                                       input bit mask_dst, input bit trap_once);
    tb_insn in;
    in           = new;
    in.index     = index;
    in.fu        = fu;
    in.rd_vd     = rd_vd;
    in.rs_vd     = rs_vd;
    in.rs_vs1    = rs_vs1;
    in.rs_vs2    = rs_vs2;
    in.rs_v0     = rs_v0;
    in.trap_once = trap_once;
    if (fu != FU_NONE) build_walk(in, mask_dst);
    return in;
  endfunction

  // WRITE DATA
  // Every write attempt gets its own value, so a stale or lost write shows.
  function automatic logic [DLEN-1:0] write_data(input int inst_id, input int widx);
    logic [DLEN-1:0] data;
    for (int c = 0; c < DLEN / 32; c++) begin
      data[32*c+:32] = (32'(inst_id) * 32'h9E37_79B1) ^ (32'(widx) * 32'h85EB_CA77) ^
                       (32'(c) * 32'hC2B2_AE3D) ^ 32'h5A5A_0000;
    end
    return data;
  endfunction

  function automatic logic [LANES-1:0] grp_poison(input int grp);
    return LANES'(grp * 5 + 3);
  endfunction

endpackage
