// =============================================================================
// vz_ram_sp_tiles.sv : single-port RAM from single-port SRAM macros
// =============================================================================

// The macro is the ASAP7 SRAM with the least area for the array. Its read
// data is assumed to hold while it is not enabled, as the behavioural
// wrapper's does.
module vz_ram_sp_tiles #(
  parameter int unsigned Depth = 256,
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

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned NumKinds = 9;
  localparam int unsigned KindDepth [NumKinds] = '{64,    64,    64,    128,    256,
                                                    256,    256,     64,      2048};
  localparam int unsigned KindWidth [NumKinds] = '{21,    25,    28,    64,     32,
                                                    34,     256,     256,     39};
  // area in units of 0.001 um2
  localparam int unsigned KindArea  [NumKinds] = '{56435, 67185, 75247, 343985, 343985,
                                                    365484, 2751883, 1517411, 3353857};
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

  logic [FullAddrW-1:0] addr_full;
  logic [     RowW-1:0] row;
  logic [     RowW-1:0] row_q;
  logic [    WideW-1:0] wr_wide;
  logic [     Rows-1:0] row_en;
  logic [TileAddrW-1:0] tile_addr;

  assign addr_full = FullAddrW'(addr_i);
  assign row       = addr_full[TileAddrW+:RowW];
  assign tile_addr = addr_full[TileAddrW-1:0];
  assign wr_wide   = WideW'(wr_data_i);

  for (genvar r = 0; r < Rows; r++) begin : gen_row_en
    assign row_en[r] = en_i && (row == RowW'(r));
  end

  // the row of the last access picks the output
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      row_q <= row;
    end
  end

  // ===========================================================================
  // Macros
  // ===========================================================================

  logic [Rows-1:0][WideW-1:0] row_data;

  for (genvar r = 0; r < Rows; r++) begin : gen_row
    for (genvar c = 0; c < Cols; c++) begin : gen_col
      if (Kind == 0) begin : gen_sram64x21
        fakeram7_64x21 u_macro (
          .clk     (clk_i),
          .ce_in   (row_en[r]),
          .we_in   (we_i),
          .addr_in (tile_addr),
          .wd_in   (wr_wide[c*TileWidth+:TileWidth]),
          .rd_out  (row_data[r][c*TileWidth+:TileWidth])
        );
      end else if (Kind == 1) begin : gen_sram64x25
        fakeram7_64x25 u_macro (
          .clk     (clk_i),
          .ce_in   (row_en[r]),
          .we_in   (we_i),
          .addr_in (tile_addr),
          .wd_in   (wr_wide[c*TileWidth+:TileWidth]),
          .rd_out  (row_data[r][c*TileWidth+:TileWidth])
        );
      end else if (Kind == 2) begin : gen_sram64x28
        fakeram7_64x28 u_macro (
          .clk     (clk_i),
          .ce_in   (row_en[r]),
          .we_in   (we_i),
          .addr_in (tile_addr),
          .wd_in   (wr_wide[c*TileWidth+:TileWidth]),
          .rd_out  (row_data[r][c*TileWidth+:TileWidth])
        );
      end else if (Kind == 3) begin : gen_sram128x64
        fakeram7_128x64 u_macro (
          .clk     (clk_i),
          .ce_in   (row_en[r]),
          .we_in   (we_i),
          .addr_in (tile_addr),
          .wd_in   (wr_wide[c*TileWidth+:TileWidth]),
          .rd_out  (row_data[r][c*TileWidth+:TileWidth])
        );
      end else if (Kind == 4) begin : gen_sram256x32
        fakeram7_256x32 u_macro (
          .clk     (clk_i),
          .ce_in   (row_en[r]),
          .we_in   (we_i),
          .addr_in (tile_addr),
          .wd_in   (wr_wide[c*TileWidth+:TileWidth]),
          .rd_out  (row_data[r][c*TileWidth+:TileWidth])
        );
      end else if (Kind == 5) begin : gen_sram256x34
        fakeram7_256x34 u_macro (
          .clk     (clk_i),
          .ce_in   (row_en[r]),
          .we_in   (we_i),
          .addr_in (tile_addr),
          .wd_in   (wr_wide[c*TileWidth+:TileWidth]),
          .rd_out  (row_data[r][c*TileWidth+:TileWidth])
        );
      end else if (Kind == 6) begin : gen_sram256x256
        fakeram7_256x256 u_macro (
          .clk     (clk_i),
          .ce_in   (row_en[r]),
          .we_in   (we_i),
          .addr_in (tile_addr),
          .wd_in   (wr_wide[c*TileWidth+:TileWidth]),
          .rd_out  (row_data[r][c*TileWidth+:TileWidth])
        );
      end else if (Kind == 7) begin : gen_sram64x256
        fakeram7_64x256 u_macro (
          .clk     (clk_i),
          .ce_in   (row_en[r]),
          .we_in   (we_i),
          .addr_in (tile_addr),
          .wd_in   (wr_wide[c*TileWidth+:TileWidth]),
          .rd_out  (row_data[r][c*TileWidth+:TileWidth])
        );
      end else begin : gen_sram2048x39
        fakeram7_2048x39 u_macro (
          .clk     (clk_i),
          .ce_in   (row_en[r]),
          .we_in   (we_i),
          .addr_in (tile_addr),
          .wd_in   (wr_wide[c*TileWidth+:TileWidth]),
          .rd_out  (row_data[r][c*TileWidth+:TileWidth])
        );
      end
    end
  end

  // unused columns of the last tile are left open
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WideW-1:0] rd_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_wide   = row_data[row_q];
  assign rd_data_o = rd_wide[Width-1:0];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_addr: assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < Depth);
  // verilog_format: on
`endif

endmodule
