// =============================================================================
// vz_secded_dec.sv : (39,32) Hsiao SECDED decoder and corrector
// =============================================================================

module vz_secded_dec
  import vz_pkg::*;
(
  input  logic [CodeW-1:0] code_i,
  output logic [WordW-1:0] data_o,
  output logic             single_o,
  output logic             double_o
);

  // same matrix as vz_secded_enc
  localparam logic [CheckW-1:0][WordW-1:0] CheckMask = {
    32'hed522910, 32'hdaa91488, 32'hb664b244, 32'h719c4e22, 32'h0f83c1e1, 32'h007fc01f, 32'h00003fff
  };

  logic [WordW-1:0]  data;
  logic [CheckW-1:0] syndrome;
  logic [WordW-1:0]  flip;
  logic              check_hit;

  assign data = code_i[WordW-1:0];

  // ===========================================================================
  // Syndrome
  // ===========================================================================

  for (genvar c = 0; c < CheckW; c++) begin : gen_syndrome
    assign syndrome[c] = code_i[WordW+c] ^ (^(data & CheckMask[c]));
  end

  // ===========================================================================
  // Correction
  // ===========================================================================

  for (genvar j = 0; j < WordW; j++) begin : gen_flip
    logic [CheckW-1:0] column;
    for (genvar c = 0; c < CheckW; c++) begin : gen_column
      assign column[c] = CheckMask[c][j];
    end
    assign flip[j] = (syndrome == column);
  end

  // weight-one syndrome, error in a check bit
  assign check_hit = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);

  assign data_o   = data ^ flip;
  assign single_o = (|flip) || check_hit;
  assign double_o = (syndrome != '0) && !single_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  always_comb begin
    a_one_flip: assert ($onehot0(flip));
    a_exclusive: assert (!(single_o && double_o));
  end
  // verilog_format: on
`endif

endmodule
