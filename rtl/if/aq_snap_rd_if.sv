// =============================================================================
// aq_snap_rd_if.sv  Snapshot read port from replica to capture
// =============================================================================

interface aq_snap_rd_if;
  import aq_pkg::*;

  logic                   req;
  logic [SNAP_ADDR_W-1:0] addr;
  logic                   gnt;
  logic                   rvalid;
  logic [ AXI_DATA_W-1:0] rdata;

  modport reader(output req, output addr, input gnt, input rvalid, input rdata);

  modport server(input req, input addr, output gnt, output rvalid, output rdata);

endinterface
