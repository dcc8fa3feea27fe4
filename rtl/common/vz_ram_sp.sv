// =============================================================================
// vz_ram_sp.sv : single-port RAM wrapper, read-first
// =============================================================================

module vz_ram_sp #(
  parameter int unsigned Depth = 32,
  parameter int unsigned Width = 32,

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             en_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wr_data_i,
  output logic [Width-1:0] rd_data_o
);

  // The array stays at module scope, where testbenches reach it.
  logic [Width-1:0] mem[Depth];

  // Synthesis refuses arrays above this size, so they are built from
  // platform macros there. Simulation always runs the model below.
`ifdef SYNTHESIS
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit          Macro       = (Depth * Width > FlopMaxBits);
`else
  localparam bit Macro = 1'b0;
`endif

  if (Macro) begin : gen_macro
    vz_ram_sp_tiles #(
      .Depth (Depth),
      .Width (Width)
    ) u_tiles (
      .clk_i     (clk_i),
      .en_i      (en_i),
      .we_i      (we_i),
      .addr_i    (addr_i),
      .wr_data_i (wr_data_i),
      .rd_data_o (rd_data_o)
    );
  end else begin : gen_flops
    // a write also returns the old word
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        rd_data_o <= mem[addr_i];
        if (we_i) begin
          mem[addr_i] <= wr_data_i;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_addr: assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < Depth);
  // verilog_format: on
`endif

endmodule
