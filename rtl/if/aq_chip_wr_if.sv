// =============================================================================
// aq_chip_wr_if.sv  Chip buffer writes from the AXI manager
// =============================================================================

interface aq_chip_wr_if;
  import aq_pkg::*;

  logic                   valid;
  logic                   buffer;
  logic [CHIP_ADDR_W-1:0] addr;
  logic [ AXI_DATA_W-1:0] data;

  modport writer(output valid, output buffer, output addr, output data);

  modport store(input valid, input buffer, input addr, input data);

endinterface
