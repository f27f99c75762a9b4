// Index fetch of indexed accesses, which reads index groups ahead and forms one element address per cycle.
module pv_lsu_index
  import pv_pkg::*;
  import pv_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    // INSTRUCTION
    input  logic            start_i,
    input  logic [     4:0] vs2_i,
    input  logic [     1:0] ieew_i,    // index EEW, log2 of bytes
    input  logic [     1:0] eew_i,     // data EEW, log2 of bytes
    input  logic [     2:0] nf_i,      // fields per segment, minus one
    input  logic [VL_W-1:0] vstart_i,
    input  logic [VL_W-1:0] evl_i,
    input  logic [VA_W-1:0] base_i,
    input  logic            run_i,     // index reads may be requested
    output logic            busy_o,    // index reads still outstanding

    // INDEX GROUP READS
    output logic             req_o,
    output logic [GRP_W-1:0] req_grp_o,
    input  logic             grant_i,
    input  logic             rsp_valid_i,
    input  logic [ DLEN-1:0] rsp_data_i,
    input  logic [LANES-1:0] rsp_poison_i,

    // ELEMENT ADDRESSES
    output logic            va_valid_o,
    output logic [VA_W-1:0] va_o,
    output logic            poison_o,    // the index word of this element is poisoned
    input  logic            pop_i        // the element walk takes this field
);

  localparam int DEPTH = 4;  // index groups buffered or requested
  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int GOFS_W = $clog2(DLEN_B);  // byte within a group
  localparam int LOCAL_W = $clog2(16 * GROUPS_PER_REG);  // group within the index group, one past
  localparam int IBYTE_W = VL_W + 3;  // byte offset of an index in its register group
  localparam int LANE_B_W = $clog2(LANE_W / 8);

  // ================================================================
  // DECLARATIONS
  // ================================================================

  // Instruction
  logic [        4:0]            vs2;
  logic [        1:0]            ieew;
  logic [        2:0]            nf;
  logic [        3:0]            field_bytes;
  logic [   VL_W-1:0]            evl;
  logic [   VA_W-1:0]            base;

  // Group requests
  logic [LOCAL_W-1:0]            rq_local;
  logic [LOCAL_W-1:0]            rq_last;
  logic [  CNT_W-1:0]            outstanding;
  logic                          req;
  logic                          grant;
  logic [IBYTE_W-1:0]            first_byte;
  logic [IBYTE_W-1:0]            last_byte;

  // Group buffer
  logic [  DEPTH-1:0][ DLEN-1:0] buf_data;
  logic [  DEPTH-1:0][LANES-1:0] buf_poison;
  logic [  PTR_W-1:0]            wr_ptr;
  logic [  PTR_W-1:0]            rd_ptr;
  logic [  CNT_W-1:0]            count;
  logic                          buf_pop;

  // Element select
  logic [   VL_W-1:0]            elem;
  logic [ GOFS_W-1:0]            offset;
  logic [ LANE_W-1:0]            shifted;
  logic [   VA_W-1:0]            index;
  logic                          index_poison;
  logic                          group_done;
  logic                          load;

  // Output stage
  logic                          out_valid;
  logic [   VA_W-1:0]            out_va;
  logic                          out_poison;
  logic [        2:0]            field;
  logic                          field_step;
  logic                          segment_pop;

  // ================================================================
  // INSTRUCTION
  // ================================================================

  assign first_byte = IBYTE_W'(vstart_i) << ieew_i;
  assign last_byte  = (IBYTE_W'(evl_i) << ieew_i) - 1'b1;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      vs2         <= vs2_i;
      ieew        <= ieew_i;
      nf          <= nf_i;
      field_bytes <= 4'd1 << eew_i;
      evl         <= evl_i;
      base        <= base_i;
      rq_local    <= LOCAL_W'(first_byte >> GOFS_W);
      rq_last     <= LOCAL_W'(last_byte >> GOFS_W);
    end else if (grant) begin
      rq_local <= rq_local + 1'b1;
    end
  end

  // ================================================================
  // GROUP REQUESTS
  // ================================================================

  // A group is requested only with a buffer place for it, because read data
  // returns a fixed time after the grant and cannot be held off.
  assign req = run_i && !start_i && rq_local <= rq_last && elem < evl
            && (count + outstanding) < CNT_W'(DEPTH);
  assign grant = req && grant_i;

  assign req_o = req;
  assign req_grp_o = GRP_W'(GRP_W'(vs2) << $clog2(GROUPS_PER_REG)) + GRP_W'(rq_local);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + CNT_W'(grant) - CNT_W'(rsp_valid_i);
    end
  end

  assign busy_o = outstanding != '0;

  // ================================================================
  // GROUP BUFFER
  // ================================================================

  always_ff @(posedge clk_i) begin
    if (rst_i || start_i) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (rsp_valid_i) wr_ptr <= wr_ptr + 1'b1;
      if (buf_pop) rd_ptr <= rd_ptr + 1'b1;
      count <= count + CNT_W'(rsp_valid_i) - CNT_W'(buf_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      buf_data[wr_ptr]   <= rsp_data_i;
      buf_poison[wr_ptr] <= rsp_poison_i;
    end
  end

  // ================================================================
  // ELEMENT SELECT
  // ================================================================

  // One stage: pick the index from the head group and add the base.
  assign offset       = GOFS_W'(elem << ieew);
  assign shifted      = LANE_W'(buf_data[rd_ptr] >> {offset, 3'b000});
  assign index_poison = buf_poison[rd_ptr][offset[GOFS_W-1:LANE_B_W]];

  always_comb begin
    unique case (ieew)
      2'd0:    index = VA_W'(shifted[7:0]);
      2'd1:    index = VA_W'(shifted[15:0]);
      2'd2:    index = VA_W'(shifted[31:0]);
      default: index = VA_W'(shifted[LANE_W-1:0]);
    endcase
  end

  assign group_done = (GOFS_W + 1)'(offset) + ((GOFS_W + 1)'(1) << ieew) == (GOFS_W + 1)'(DLEN_B);
  assign load = count != '0 && elem < evl && (!out_valid || segment_pop);
  assign buf_pop = load && (group_done || elem + 1'b1 == evl);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      elem <= vstart_i;
    end else if (load) begin
      elem <= elem + 1'b1;
    end
  end

  // ================================================================
  // OUTPUT STAGE
  // ================================================================

  // The address of a segment stays here for all its fields and steps by one
  // field width per pop. Its index is taken at the pop of the last field.
  assign field_step  = pop_i && field != nf;
  assign segment_pop = pop_i && field == nf;

  always_ff @(posedge clk_i) begin
    if (rst_i || start_i) begin
      out_valid <= 1'b0;
    end else if (load) begin
      out_valid <= 1'b1;
    end else if (segment_pop) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || start_i) begin
      field <= '0;
    end else if (segment_pop) begin
      field <= '0;
    end else if (field_step) begin
      field <= field + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_va     <= base + index;
      out_poison <= index_poison;
    end else if (field_step) begin
      out_va <= out_va + VA_W'(field_bytes);
    end
  end

  assign va_valid_o = out_valid;
  assign va_o       = out_va;
  assign poison_o   = out_poison;

endmodule
