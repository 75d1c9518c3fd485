// =============================================================================
// aq_record_if.sv  Result records and abort from sequencer to host
// =============================================================================

interface aq_record_if;
  import aq_pkg::*;

  // record, one per job in submission order
  logic                                    valid;
  logic                                    ready;
  logic [RECORD_WORDS-1:0][AXI_DATA_W-1:0] data;

  // abort
  logic                                    abort_request;
  logic                                    abort_dropped;
  logic                                    abort_taken;
  logic [       SEQ_W-1:0]                 abort_seq;

  // status
  logic                                    busy;
  logic [       SEQ_W-1:0]                 current_seq;

  modport sequencer(
      output valid,
      input ready,
      output data,
      input abort_request,
      output abort_dropped,
      output abort_taken,
      output abort_seq,
      output busy,
      output current_seq
  );

  modport host(
      input valid,
      output ready,
      input data,
      output abort_request,
      input abort_dropped,
      input abort_taken,
      input abort_seq,
      input busy,
      input current_seq
  );

endinterface
