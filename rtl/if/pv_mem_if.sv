// Physical accesses from the address pipeline to the memory side.
//
// Reads and read data are in order. A read is sent only with space for all
// of its beats in the load data buffer, and read data leaves the buffer in
// read order. A store burst is announced by its address
// and followed, possibly much later, by its data beats in burst order. A data
// beat names the highest element it carries, and a burst may leave once that
// element of its last beat has been released.
interface pv_mem_if;
  import pv_pkg::*;

  localparam int RDE_W = AXI_MAX_BEATS * ELEM_W;  // element of each read beat

  // READ BURSTS
  logic              rd_valid;
  logic              rd_ready;
  logic [  PA_W-1:0] rd_addr;  // beat aligned
  logic [       2:0] rd_beats;  // 1 to AXI_MAX_BEATS
  logic [ MID_W-1:0] rd_mid;
  // Element that a read error of each beat traps or trims at, beat 0 in the
  // low bits. It is the first active element with a byte in that beat.
  // Requests of single elements (strided, indexed, masked segment) also
  // carry that element's address, which the queued status cannot work out
  // for them.
  logic [ RDE_W-1:0] rd_elem;
  logic [  VA_W-1:0] rd_elem_va;

  // READ DATA
  logic              rdat_valid;
  logic              rdat_ready;
  logic [MEM_DW-1:0] rdat_data;
  logic              rdat_err;
  logic              rdat_last;
  logic [ MID_W-1:0] rdat_mid;

  // STORE BURSTS
  logic              sa_valid;
  logic              sa_ready;
  logic [  PA_W-1:0] sa_addr;  // beat aligned
  logic [       2:0] sa_beats;
  logic [ MID_W-1:0] sa_mid;
  logic [ TAG_W-1:0] sa_tag;
  logic [  VA_W-1:0] sa_vaddr;  // first element's virtual address, for the error log

  // STORE DATA
  logic              sd_valid;
  logic              sd_ready;
  logic [MEM_DW-1:0] sd_data;
  logic [MEM_DB-1:0] sd_strb;
  logic [ELEM_W-1:0] sd_elem_last;  // highest element index with a byte in this beat
  logic              sd_last;
  logic [ MID_W-1:0] sd_mid;

  modport lsu(
      output rd_valid,
      output rd_addr,
      output rd_beats,
      output rd_mid,
      output rd_elem,
      output rd_elem_va,
      input rd_ready,
      input rdat_valid,
      input rdat_data,
      input rdat_err,
      input rdat_last,
      input rdat_mid,
      output rdat_ready,
      output sa_valid,
      output sa_addr,
      output sa_beats,
      output sa_mid,
      output sa_tag,
      output sa_vaddr,
      input sa_ready,
      output sd_valid,
      output sd_data,
      output sd_strb,
      output sd_elem_last,
      output sd_last,
      output sd_mid,
      input sd_ready
  );
  modport mem(
      input rd_valid,
      input rd_addr,
      input rd_beats,
      input rd_mid,
      input rd_elem,
      input rd_elem_va,
      output rd_ready,
      output rdat_valid,
      output rdat_data,
      output rdat_err,
      output rdat_last,
      output rdat_mid,
      input rdat_ready,
      input sa_valid,
      input sa_addr,
      input sa_beats,
      input sa_mid,
      input sa_tag,
      input sa_vaddr,
      output sa_ready,
      input sd_valid,
      input sd_data,
      input sd_strb,
      input sd_elem_last,
      input sd_last,
      input sd_mid,
      output sd_ready
  );
  modport mon(
      input rd_valid,
      input rd_addr,
      input rd_beats,
      input rd_mid,
      input rd_elem,
      input rd_elem_va,
      input rd_ready,
      input rdat_valid,
      input rdat_data,
      input rdat_err,
      input rdat_last,
      input rdat_mid,
      input rdat_ready,
      input sa_valid,
      input sa_addr,
      input sa_beats,
      input sa_mid,
      input sa_tag,
      input sa_vaddr,
      input sa_ready,
      input sd_valid,
      input sd_data,
      input sd_strb,
      input sd_elem_last,
      input sd_last,
      input sd_mid,
      input sd_ready
  );
endinterface
