// Store release and memory status between commit and the memory path.
interface pv_memctl_if;
  import pv_pkg::*;

  localparam int WR_CNT_W = $clog2(AXI_MAX_BURSTS + 1);

  // TRANSLATION PROGRESS OF THE OLDEST STORE (memory path)
  // Elements below st_prog_count of st_prog_slot are translated without fault,
  // both halves of a straddling element included. The count never decreases.
  // Masked-off elements need no translation, so a store that traps or stops
  // at element k has every element below k ready even if the count is lower.
  logic                st_prog_valid;
  logic [  SLOT_W-1:0] st_prog_slot;
  logic [    VL_W-1:0] st_prog_count;
  logic                st_prog_done;  // every element of the slot is translated without fault

  // LOAD DATA (memory path)
  // Every element of ld_done_slot is translated without fault and every beat
  // has returned without error, although its last groups may still wait for
  // their write grant. A load that traps, stops or is trimmed gets no pulse.
  logic                ld_done_valid;
  logic [  SLOT_W-1:0] ld_done_slot;

  // QUEUED ACCESS (memory path, for q_mid from commit)
  // The load's or store's requests have all been issued (q_end), either in
  // full (q_clean), up to a fault or first read error at q_vstart that commit
  // takes in the queue or the slot (q_fault), or up to a fault that trims the
  // vl of a fault-only-first load to q_vstart (q_trim). q_started is set once
  // the address pipeline has taken the access. Per memory id, rd_open marks a
  // read burst that awaits its last beat and rd_fail a beat with an error.
  logic [   MID_W-1:0] q_mid;
  logic                q_started;
  logic                q_end;
  logic                q_clean;
  logic                q_fault;
  logic                q_trim;
  logic                q_stop;  // ended by an interrupt stop at q_vstart
  logic [         5:0] q_cause;
  logic [    VA_W-1:0] q_tval;
  logic [    VL_W-1:0] q_vstart;
  logic [    MIDS-1:0] rd_open;
  logic [    MIDS-1:0] rd_fail;

  // FIRST READ ERROR (memory path)
  // Pulsed when rd_fail of rd_err_mid is set, with the element of the failed
  // beat and, for a request of single elements, its address, both from the
  // read request. q_err is set once the load-store unit holds that element
  // for q_mid, so that the load can trap, or a fault-only-first load be
  // trimmed, at it without waiting for its later beats or its write-back.
  logic                rd_err_valid;
  logic [   MID_W-1:0] rd_err_mid;
  logic [  ELEM_W-1:0] rd_err_elem;
  logic [    VA_W-1:0] rd_err_va;
  logic                q_err;

  // RELEASE (commit)
  // Elements below rel_count of rel_slot are committed and may leave. Every
  // element of a slot marked in the control interface's committed mask may leave.
  logic                rel_valid;
  logic [  SLOT_W-1:0] rel_slot;
  logic [    VL_W-1:0] rel_count;

  // STATUS (memory path)
  logic                wr_idle;  // store buffer empty, no write burst awaiting B
  logic                rd_idle;  // no read burst awaiting data
  logic                wr_owed;  // a released write burst awaits its response

  // WRITE PROGRESS (memory path)
  // A burst is out once its last beat has moved to the port register, or
  // once it has been dropped as dead. Bursts go out in allocation order.
  logic [WR_CNT_W-1:0] wr_unsent;  // bursts allocated and not yet out
  logic                wr_burst_out;
  logic                wr_beat_held;  // the port register holds a write beat not yet taken

  modport lsu(
      output st_prog_valid,
      output st_prog_slot,
      output st_prog_count,
      output st_prog_done,
      output ld_done_valid,
      output ld_done_slot,
      input q_mid,
      output q_started,
      output q_end,
      output q_clean,
      output q_fault,
      output q_trim,
      output q_stop,
      output q_cause,
      output q_tval,
      output q_vstart,
      output q_err,
      input rd_err_valid,
      input rd_err_mid,
      input rd_err_elem,
      input rd_err_va
  );
  modport mem(
      input rel_valid,
      input rel_slot,
      input rel_count,
      output wr_idle,
      output rd_idle,
      output wr_owed,
      output wr_unsent,
      output wr_burst_out,
      output wr_beat_held,
      output rd_open,
      output rd_fail,
      output rd_err_valid,
      output rd_err_mid,
      output rd_err_elem,
      output rd_err_va
  );
  modport commit(
      input st_prog_valid,
      input st_prog_slot,
      input st_prog_count,
      input st_prog_done,
      input ld_done_valid,
      input ld_done_slot,
      output rel_valid,
      output rel_slot,
      output rel_count,
      input wr_idle,
      input rd_idle,
      input wr_owed,
      input wr_unsent,
      input wr_burst_out,
      input wr_beat_held,
      output q_mid,
      input q_started,
      input q_end,
      input q_clean,
      input q_fault,
      input q_trim,
      input q_stop,
      input q_cause,
      input q_tval,
      input q_vstart,
      input rd_open,
      input rd_fail,
      input q_err
  );
endinterface
