# =============================================================================
# M07.eqy : bank-set arbiter, priority update loop run one past NumClients
# =============================================================================

# Both instances of the scratchpad: the read arbiter (2 clients) and the write
# arbiter (2 clients and the scrub write-back), side by side under a wrapper.
# The gate is build/eqy/M07/gate.sv, made by eqy.mk from the table row.
# Every x the front end makes, such as an out-of-range read, becomes a free
# value in each cycle, on both sides, so a proof holds whatever a simulator
# or a synthesis tool returns for such a read.
# Every partition is proved with PDR through SymbiYosys, which is unbounded,
# and the row's control gate in controls.tsv fails the same proof. The bits
# of each net share one partition, which keeps the count of SymbiYosys runs
# within the time limit.

[gold]
read_slang --ignore-assertions -G NumClients=2 rtl/pkg/vz_pkg.sv rtl/spad/vz_spad_arb.sv --top vz_spad_arb
rename vz_spad_arb vz_spad_arb_rd
read_slang --ignore-assertions -G NumClients=3 rtl/pkg/vz_pkg.sv rtl/spad/vz_spad_arb.sv --top vz_spad_arb
rename vz_spad_arb vz_spad_arb_wr
read_verilog -sv <<EOT
module m07_top (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         rd_block_i,
  input  logic [  1:0] rd_valid_i,
  input  logic [255:0] rd_en_i,
  output logic [  1:0] rd_gnt_o,
  input  logic         wr_block_i,
  input  logic [  2:0] wr_valid_i,
  input  logic [383:0] wr_en_i,
  output logic [  2:0] wr_gnt_o
);
  vz_spad_arb_rd u_rd (.clk_i(clk_i), .rst_ni(rst_ni), .block_i(rd_block_i), .valid_i(rd_valid_i), .en_i(rd_en_i), .gnt_o(rd_gnt_o));
  vz_spad_arb_wr u_wr (.clk_i(clk_i), .rst_ni(rst_ni), .block_i(wr_block_i), .valid_i(wr_valid_i), .en_i(wr_en_i), .gnt_o(wr_gnt_o));
endmodule
EOT
setundef -anyseq
prep -top m07_top

[gate]
read_slang --ignore-assertions -G NumClients=2 rtl/pkg/vz_pkg.sv build/eqy/M07/gate.sv --top vz_spad_arb
rename vz_spad_arb vz_spad_arb_rd
read_slang --ignore-assertions -G NumClients=3 rtl/pkg/vz_pkg.sv build/eqy/M07/gate.sv --top vz_spad_arb
rename vz_spad_arb vz_spad_arb_wr
read_verilog -sv <<EOT
module m07_top (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         rd_block_i,
  input  logic [  1:0] rd_valid_i,
  input  logic [255:0] rd_en_i,
  output logic [  1:0] rd_gnt_o,
  input  logic         wr_block_i,
  input  logic [  2:0] wr_valid_i,
  input  logic [383:0] wr_en_i,
  output logic [  2:0] wr_gnt_o
);
  vz_spad_arb_rd u_rd (.clk_i(clk_i), .rst_ni(rst_ni), .block_i(rd_block_i), .valid_i(rd_valid_i), .en_i(rd_en_i), .gnt_o(rd_gnt_o));
  vz_spad_arb_wr u_wr (.clk_i(clk_i), .rst_ni(rst_ni), .block_i(wr_block_i), .valid_i(wr_valid_i), .en_i(wr_en_i), .gnt_o(wr_gnt_o));
endmodule
EOT
setundef -anyseq
prep -top m07_top

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
