// =============================================================================
// fakeram7_2048x39.sv  Simulation model of the ASAP7 fakeram macro
// =============================================================================

// The platform's own model ORs write data into the old word, so it is not used.
// The output is undefined after a write or a cycle without ce_in, because the
// macro's Liberty view states nothing there.

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem[2048];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
