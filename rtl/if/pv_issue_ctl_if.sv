// Control of the issue unit by commit.
interface pv_issue_ctl_if;
  import pv_pkg::*;

  logic                             flush;  // drop every queued instruction
  logic                             hold;  // dispatch nothing this cycle
  logic                             irq_stop_next;  // dispatch the next instruction as stopped
  logic                             window_empty;  // no slot allocated and no response owed

  // Issue queue occupancy for the fence, straight from the queue registers
  logic   [IQ_DEPTH-1:0][TAG_W-1:0] queue_tag;  // by storage index
  logic   [IQ_PTR_W-1:0]            queue_head;
  logic   [IQ_CNT_W-1:0]            queue_count;

  // Instruction accepted this cycle and removed by a kill or a trap flush, from the issue port
  logic                             accept_killed;
  logic   [   TAG_W-1:0]            accept_killed_tag;

  // Architectural state loaded into the dispatch-time copies after a trap or stop
  logic                             restore;
  vtype_t                           arch_vtype;
  logic   [    VL_W-1:0]            arch_vl;
  logic   [  ELEM_W-1:0]            arch_vstart;

  modport commit(
      output flush,
      output hold,
      output irq_stop_next,
      output window_empty,
      output restore,
      output arch_vtype,
      output arch_vl,
      output arch_vstart,
      input queue_tag,
      input queue_head,
      input queue_count,
      input accept_killed,
      input accept_killed_tag
  );
  modport issue(
      input flush,
      input hold,
      input irq_stop_next,
      input window_empty,
      input restore,
      input arch_vtype,
      input arch_vl,
      input arch_vstart,
      output queue_tag,
      output queue_head,
      output queue_count,
      output accept_killed,
      output accept_killed_tag
  );
endinterface
