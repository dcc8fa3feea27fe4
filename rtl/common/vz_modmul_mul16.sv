// =============================================================================
// vz_modmul_mul16.sv : 16x16 partial product, optionally truncated
// =============================================================================

module vz_modmul_mul16 #(
  parameter int unsigned ProdW = 32,

  localparam int unsigned PartW = 16
) (
  input  logic [PartW-1:0] a_i,
  input  logic [PartW-1:0] b_i,
  output logic [ProdW-1:0] prod_o
);

  localparam int unsigned FullW = 2 * PartW;

  // only the low ProdW columns are built when truncated
  assign prod_o = ProdW'(FullW'(a_i) * FullW'(b_i));

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  if (ProdW < 1 || ProdW > FullW) begin : gen_width_check
    $error("vz_modmul_mul16: ProdW must be 1 to 32");
  end
  // verilog_format: on
`endif

endmodule
