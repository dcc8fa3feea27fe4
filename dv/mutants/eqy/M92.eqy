# =============================================================================
# M92.eqy : side arbiter, request shape loop run one past NumClients
# =============================================================================

# Both sides of the scratchpad in the top level: the read side (4 compute
# clients) and the write side (4 compute clients and the scrub write-back),
# side by side under a wrapper. The gate is build/eqy/M92/gate.sv, made by
# eqy.mk from the table row.
# Every x the front end makes, such as an out-of-range read, becomes a free
# value in each cycle, on both sides, so a proof holds whatever a simulator
# or a synthesis tool returns for such a read.
# Every partition is proved with PDR through SymbiYosys, which is unbounded,
# and the row's control gate in controls.tsv fails the same proof. The bits
# of each net share one partition, which keeps the count of SymbiYosys runs
# within the time limit.

[gold]
read_slang --ignore-assertions -G NumClients=4 rtl/pkg/vz_pkg.sv rtl/spad/vz_spad_arb.sv rtl/spad/vz_spad_side.sv --top vz_spad_side
rename vz_spad_side vz_spad_side_rd
read_slang --ignore-assertions -G NumClients=5 rtl/pkg/vz_pkg.sv rtl/spad/vz_spad_arb.sv rtl/spad/vz_spad_side.sv --top vz_spad_side
rename vz_spad_side vz_spad_side_wr
read_verilog -sv <<EOT
module m92_top (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         rd_block_i,
  input  logic [  3:0] rd_valid_i,
  input  logic [511:0] rd_en_i,
  output logic [  3:0] rd_gnt_o,
  input  logic         rd_xfer_valid_i,
  input  logic [127:0] rd_xfer_en_i,
  output logic [  7:0] rd_xfer_gnt_o,
  output logic         rd_yield_done_o,
  output logic [  4:0] rd_yield_beats_o,
  input  logic         wr_block_i,
  input  logic [  4:0] wr_valid_i,
  input  logic [639:0] wr_en_i,
  output logic [  4:0] wr_gnt_o,
  input  logic         wr_xfer_valid_i,
  input  logic [127:0] wr_xfer_en_i,
  output logic [  7:0] wr_xfer_gnt_o,
  output logic         wr_yield_done_o,
  output logic [  4:0] wr_yield_beats_o
);
  vz_spad_side_rd u_rd (.clk_i(clk_i), .rst_ni(rst_ni), .block_i(rd_block_i), .valid_i(rd_valid_i), .en_i(rd_en_i), .gnt_o(rd_gnt_o), .xfer_valid_i(rd_xfer_valid_i), .xfer_en_i(rd_xfer_en_i), .xfer_gnt_o(rd_xfer_gnt_o), .yield_done_o(rd_yield_done_o), .yield_beats_o(rd_yield_beats_o));
  vz_spad_side_wr u_wr (.clk_i(clk_i), .rst_ni(rst_ni), .block_i(wr_block_i), .valid_i(wr_valid_i), .en_i(wr_en_i), .gnt_o(wr_gnt_o), .xfer_valid_i(wr_xfer_valid_i), .xfer_en_i(wr_xfer_en_i), .xfer_gnt_o(wr_xfer_gnt_o), .yield_done_o(wr_yield_done_o), .yield_beats_o(wr_yield_beats_o));
endmodule
EOT
setundef -anyseq
prep -top m92_top

[gate]
read_slang --ignore-assertions -G NumClients=4 rtl/pkg/vz_pkg.sv rtl/spad/vz_spad_arb.sv build/eqy/M92/gate.sv --top vz_spad_side
rename vz_spad_side vz_spad_side_rd
read_slang --ignore-assertions -G NumClients=5 rtl/pkg/vz_pkg.sv rtl/spad/vz_spad_arb.sv build/eqy/M92/gate.sv --top vz_spad_side
rename vz_spad_side vz_spad_side_wr
read_verilog -sv <<EOT
module m92_top (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         rd_block_i,
  input  logic [  3:0] rd_valid_i,
  input  logic [511:0] rd_en_i,
  output logic [  3:0] rd_gnt_o,
  input  logic         rd_xfer_valid_i,
  input  logic [127:0] rd_xfer_en_i,
  output logic [  7:0] rd_xfer_gnt_o,
  output logic         rd_yield_done_o,
  output logic [  4:0] rd_yield_beats_o,
  input  logic         wr_block_i,
  input  logic [  4:0] wr_valid_i,
  input  logic [639:0] wr_en_i,
  output logic [  4:0] wr_gnt_o,
  input  logic         wr_xfer_valid_i,
  input  logic [127:0] wr_xfer_en_i,
  output logic [  7:0] wr_xfer_gnt_o,
  output logic         wr_yield_done_o,
  output logic [  4:0] wr_yield_beats_o
);
  vz_spad_side_rd u_rd (.clk_i(clk_i), .rst_ni(rst_ni), .block_i(rd_block_i), .valid_i(rd_valid_i), .en_i(rd_en_i), .gnt_o(rd_gnt_o), .xfer_valid_i(rd_xfer_valid_i), .xfer_en_i(rd_xfer_en_i), .xfer_gnt_o(rd_xfer_gnt_o), .yield_done_o(rd_yield_done_o), .yield_beats_o(rd_yield_beats_o));
  vz_spad_side_wr u_wr (.clk_i(clk_i), .rst_ni(rst_ni), .block_i(wr_block_i), .valid_i(wr_valid_i), .en_i(wr_en_i), .gnt_o(wr_gnt_o), .xfer_valid_i(wr_xfer_valid_i), .xfer_en_i(wr_xfer_en_i), .xfer_gnt_o(wr_xfer_gnt_o), .yield_done_o(wr_yield_done_o), .yield_beats_o(wr_yield_beats_o));
endmodule
EOT
setundef -anyseq
prep -top m92_top

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
