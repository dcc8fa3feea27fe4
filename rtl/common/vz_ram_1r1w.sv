// =============================================================================
// vz_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module vz_ram_1r1w #(
  parameter int unsigned Depth = 32,
  parameter int unsigned Width = 32,

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,

  // write port
  input  logic             wr_en_i,
  input  logic [AddrW-1:0] wr_addr_i,
  input  logic [Width-1:0] wr_data_i,

  // read port
  input  logic             rd_en_i,
  input  logic [AddrW-1:0] rd_addr_i,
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
    vz_ram_1r1w_tiles #(
      .Depth (Depth),
      .Width (Width)
    ) u_tiles (
      .clk_i     (clk_i),
      .wr_en_i   (wr_en_i),
      .wr_addr_i (wr_addr_i),
      .wr_data_i (wr_data_i),
      .rd_en_i   (rd_en_i),
      .rd_addr_i (rd_addr_i),
      .rd_data_o (rd_data_o)
    );
  end else begin : gen_flops
    // read before write on the same address returns the old word
    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_o <= mem[rd_addr_i];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_wr_addr: assert property (@(posedge clk_i) wr_en_i |-> 32'(wr_addr_i) < Depth);
  a_rd_addr: assert property (@(posedge clk_i) rd_en_i |-> 32'(rd_addr_i) < Depth);
  // verilog_format: on
`endif

endmodule
