// Drain chain that holds a shootdown acknowledgement until every access
// translated under the old mapping has finished or been squashed.
//
// Translation pulses req once its own old requests have all been handed to the
// address pipeline. The address pipeline pulses mem_req once its own old
// requests have all been handed to the memory side. A done output drops in
// the cycle after the pulse it answers and rises once every old access it
// held has left.
interface pv_sdrain_if;
  logic req;
  logic mem_req;
  logic lsu_done;  // mem_req has been sent for the last req
  logic mem_done;  // reads awaiting data and store bursts awaiting B at mem_req are gone

  modport xlate(output req, input lsu_done, input mem_done);
  modport lsu(input req, output mem_req, output lsu_done);
  modport mem(input mem_req, output mem_done);
endinterface
