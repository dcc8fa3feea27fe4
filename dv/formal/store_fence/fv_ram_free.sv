// =============================================================================
// fv_ram_free.sv : record RAM tiles returning free words
// =============================================================================

// The step record words reach only the step fields handed to address
// generation, which the fence harness leaves free, so the tiles return a
// free word in every cycle.
module vz_ram_1r1w_tiles #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 64,

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,

  // write port
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic             wr_en_i,
  input  logic [AddrW-1:0] wr_addr_i,
  input  logic [Width-1:0] wr_data_i,

  // read port
  input  logic             rd_en_i,
  input  logic [AddrW-1:0] rd_addr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [Width-1:0] rd_data_o
);

  (* anyseq *) logic [Width-1:0] word;

  always_ff @(posedge clk_i) begin
    rd_data_o <= word;
  end

endmodule
