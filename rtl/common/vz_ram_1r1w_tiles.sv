// =============================================================================
// vz_ram_1r1w_tiles.sv : one-read one-write RAM from register-file macros
// =============================================================================

// The macro is the ASAP7 register file with the least area for the array.
// Its read data is assumed to hold while the read enable is low, as the
// behavioural wrapper's does.
module vz_ram_1r1w_tiles #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 64,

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

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned NumKinds = 3;
  localparam int unsigned KindDepth [NumKinds] = '{32,    64,     128};
  localparam int unsigned KindWidth [NumKinds] = '{46,    64,     64};
  // area in units of 0.001 um2
  localparam int unsigned KindArea  [NumKinds] = '{82413, 229324, 275188};
  // verilog_format: on

  function automatic int unsigned tiles_of(int unsigned kind);
    return ((Depth + KindDepth[kind] - 1) / KindDepth[kind]) *
           ((Width + KindWidth[kind] - 1) / KindWidth[kind]);
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best = 0;
    for (int unsigned k = 1; k < NumKinds; k++) begin
      if (longint'(tiles_of(k)) * KindArea[k] < longint'(tiles_of(best)) * KindArea[best]) begin
        best = k;
      end
    end
    return best;
  endfunction

  localparam int unsigned Kind      = best_kind();
  localparam int unsigned TileDepth = KindDepth[Kind];
  localparam int unsigned TileWidth = KindWidth[Kind];
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned Rows      = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols      = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned RowW      = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned FullAddrW = RowW + TileAddrW;
  localparam int unsigned WideW     = Cols * TileWidth;

  // ===========================================================================
  // Address split
  // ===========================================================================

  logic [FullAddrW-1:0] wr_full;
  logic [FullAddrW-1:0] rd_full;
  logic [     RowW-1:0] wr_row;
  logic [     RowW-1:0] rd_row;
  logic [     RowW-1:0] rd_row_q;
  logic [    WideW-1:0] wr_wide;
  logic [     Rows-1:0] wr_row_en;
  logic [     Rows-1:0] rd_row_en;

  assign wr_full = FullAddrW'(wr_addr_i);
  assign rd_full = FullAddrW'(rd_addr_i);
  assign wr_row  = wr_full[TileAddrW+:RowW];
  assign rd_row  = rd_full[TileAddrW+:RowW];
  assign wr_wide = WideW'(wr_data_i);

  for (genvar r = 0; r < Rows; r++) begin : gen_row_en
    assign wr_row_en[r] = wr_en_i && (wr_row == RowW'(r));
    assign rd_row_en[r] = rd_en_i && (rd_row == RowW'(r));
  end

  // the row of the last read picks the output
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_row_q <= rd_row;
    end
  end

  // ===========================================================================
  // Macros
  // ===========================================================================

  logic [Rows-1:0][WideW-1:0] row_data;

  for (genvar r = 0; r < Rows; r++) begin : gen_row
    for (genvar c = 0; c < Cols; c++) begin : gen_col
      if (Kind == 0) begin : gen_rf32x46
        fakeregfile_32x46 u_macro (
          .wclk      (clk_i),
          .wen_in    (wr_row_en[r]),
          .waddr_in  (wr_full[TileAddrW-1:0]),
          .wdata_in  (wr_wide[c*TileWidth+:TileWidth]),
          .wmask_in  ({TileWidth{1'b1}}),
          .rclk      (clk_i),
          .ren_in    (rd_row_en[r]),
          .raddr_in  (rd_full[TileAddrW-1:0]),
          .rdata_out (row_data[r][c*TileWidth+:TileWidth])
        );
      end else if (Kind == 1) begin : gen_rf64x64
        fakeregfile_64x64 u_macro (
          .wclk      (clk_i),
          .wen_in    (wr_row_en[r]),
          .waddr_in  (wr_full[TileAddrW-1:0]),
          .wdata_in  (wr_wide[c*TileWidth+:TileWidth]),
          .wmask_in  ({TileWidth{1'b1}}),
          .rclk      (clk_i),
          .ren_in    (rd_row_en[r]),
          .raddr_in  (rd_full[TileAddrW-1:0]),
          .rdata_out (row_data[r][c*TileWidth+:TileWidth])
        );
      end else begin : gen_rf128x64
        fakeregfile_128x64 u_macro (
          .wclk      (clk_i),
          .wen_in    (wr_row_en[r]),
          .waddr_in  (wr_full[TileAddrW-1:0]),
          .wdata_in  (wr_wide[c*TileWidth+:TileWidth]),
          .wmask_in  ({TileWidth{1'b1}}),
          .rclk      (clk_i),
          .ren_in    (rd_row_en[r]),
          .raddr_in  (rd_full[TileAddrW-1:0]),
          .rdata_out (row_data[r][c*TileWidth+:TileWidth])
        );
      end
    end
  end

  // unused columns of the last tile are left open
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WideW-1:0] rd_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_wide   = row_data[rd_row_q];
  assign rd_data_o = rd_wide[Width-1:0];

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
