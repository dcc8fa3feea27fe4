// =============================================================================
// vz_secded_enc.sv : (39,32) Hsiao SECDED encoder
// =============================================================================

module vz_secded_enc
  import vz_pkg::*;
(
  input  logic [WordW-1:0] data_i,
  output logic [CodeW-1:0] code_o
);

  // ===========================================================================
  // Parity-check matrix
  // ===========================================================================

  // No check bit is inverted, so the all-zero word is a codeword. Each data
  // column has weight three and each check column weight one.
  //
  //   check | data bits                                  | mask
  //   ------+--------------------------------------------+-------------
  //   c0    | 0-13                                       | 32'h00003fff
  //   c1    | 0-4 14-22                                  | 32'h007fc01f
  //   c2    | 0 5-8 14-17 23-27                          | 32'h0f83c1e1
  //   c3    | 1 5 9-11 14 18-20 23 24 28-30              | 32'h719c4e22
  //   c4    | 2 6 9 12 13 15 18 21 22 25 26 28 29 31     | 32'hb664b244
  //   c5    | 3 7 10 12 16 19 21 23 25 27 28 30 31       | 32'hdaa91488
  //   c6    | 4 8 11 13 17 20 22 24 26 27 29-31          | 32'hed522910

  localparam logic [CheckW-1:0][WordW-1:0] CheckMask = {
    32'hed522910, 32'hdaa91488, 32'hb664b244, 32'h719c4e22, 32'h0f83c1e1, 32'h007fc01f, 32'h00003fff
  };

  logic [CheckW-1:0] check;

  for (genvar c = 0; c < CheckW; c++) begin : gen_check
    assign check[c] = ^(data_i & CheckMask[c]);
  end

  assign code_o = {check, data_i};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // weight three and distinct, as the decoder expects
  localparam int unsigned BitIdxW = $clog2(WordW);

  function automatic logic [CheckW-1:0] column(input logic [BitIdxW-1:0] j);
    logic [CheckW-1:0] col;
    for (int bit_idx = 0; bit_idx < CheckW; bit_idx++) begin
      col[bit_idx] = CheckMask[bit_idx][j];
    end
    return col;
  endfunction

  function automatic bit columns_ok();
    for (int j = 0; j < WordW; j++) begin
      if ($countones(column(BitIdxW'(j))) != 3) begin
        return 1'b0;
      end
      for (int i = 0; i < j; i++) begin
        if (column(BitIdxW'(i)) == column(BitIdxW'(j))) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  if (!columns_ok()) begin : gen_matrix_check
    $error("vz_secded_enc: parity-check matrix is not a Hsiao code");
  end
  // verilog_format: on
`endif

endmodule
