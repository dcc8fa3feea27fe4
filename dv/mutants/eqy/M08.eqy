# =============================================================================
# M08.eqy : bank slice, row flop loop run one past NumRdClients
# =============================================================================

# The scratchpad's bank (2 read and 2 write clients) at 32768 rows (AddrW 15,
# default configuration) and 2048 rows (AddrW 11, simulation configuration),
# side by side under a wrapper. The gate is build/eqy/M08/gate.sv, made by
# eqy.mk from the table row.
# Every x the front end makes, such as an out-of-range read, becomes a free
# value in each cycle, on both sides, so a proof holds whatever a simulator
# or a synthesis tool returns for such a read.
# Every partition is proved with PDR through SymbiYosys, which is unbounded,
# and the row's control gate in controls.tsv fails the same proof. The bits
# of each net share one partition, which keeps the count of SymbiYosys runs
# within the time limit.

[gold]
read_slang --ignore-assertions -G AddrW=15 rtl/pkg/vz_pkg.sv rtl/common/vz_secded_enc.sv rtl/common/vz_secded_dec.sv rtl/spad/vz_spad_bank.sv --top vz_spad_bank
rename vz_spad_bank vz_spad_bank_15
read_slang --ignore-assertions -G AddrW=11 rtl/pkg/vz_pkg.sv rtl/common/vz_secded_enc.sv rtl/common/vz_secded_dec.sv rtl/spad/vz_spad_bank.sv --top vz_spad_bank
rename vz_spad_bank vz_spad_bank_11
read_verilog -sv <<EOT
module m08_top (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic [1:0] b15_rd_gnt_i,
  input  logic [1:0] b15_rd_en_i,
  input  logic [29:0] b15_rd_row_i,
  input  logic b15_scrub_rd_i,
  input  logic [14:0] b15_scrub_row_i,
  input  logic [1:0] b15_wr_gnt_i,
  input  logic [1:0] b15_wr_en_i,
  input  logic [29:0] b15_wr_row_i,
  input  logic [63:0] b15_wr_data_i,
  input  logic b15_scrub_wr_i,
  input  logic [31:0] b15_scrub_data_i,
  input  logic b15_clear_i,
  input  logic [14:0] b15_clear_row_i,
  output logic b15_ram_wr_en_o,
  output logic [14:0] b15_ram_wr_addr_o,
  output logic [38:0] b15_ram_wr_data_o,
  output logic b15_ram_rd_en_o,
  output logic [14:0] b15_ram_rd_addr_o,
  input  logic [38:0] b15_ram_rd_data_i,
  output logic [31:0] b15_rd_data_o,
  output logic [1:0] b15_rd_poison_o,
  output logic b15_rd_single_o,
  output logic b15_rd_double_o,
  output logic b15_wr_hit_o,
  input  logic [1:0] b11_rd_gnt_i,
  input  logic [1:0] b11_rd_en_i,
  input  logic [21:0] b11_rd_row_i,
  input  logic b11_scrub_rd_i,
  input  logic [10:0] b11_scrub_row_i,
  input  logic [1:0] b11_wr_gnt_i,
  input  logic [1:0] b11_wr_en_i,
  input  logic [21:0] b11_wr_row_i,
  input  logic [63:0] b11_wr_data_i,
  input  logic b11_scrub_wr_i,
  input  logic [31:0] b11_scrub_data_i,
  input  logic b11_clear_i,
  input  logic [10:0] b11_clear_row_i,
  output logic b11_ram_wr_en_o,
  output logic [10:0] b11_ram_wr_addr_o,
  output logic [38:0] b11_ram_wr_data_o,
  output logic b11_ram_rd_en_o,
  output logic [10:0] b11_ram_rd_addr_o,
  input  logic [38:0] b11_ram_rd_data_i,
  output logic [31:0] b11_rd_data_o,
  output logic [1:0] b11_rd_poison_o,
  output logic b11_rd_single_o,
  output logic b11_rd_double_o,
  output logic b11_wr_hit_o
);
  vz_spad_bank_15 u_b15 (.clk_i(clk_i), .rst_ni(rst_ni), .rd_gnt_i(b15_rd_gnt_i), .rd_en_i(b15_rd_en_i), .rd_row_i(b15_rd_row_i), .scrub_rd_i(b15_scrub_rd_i), .scrub_row_i(b15_scrub_row_i), .wr_gnt_i(b15_wr_gnt_i), .wr_en_i(b15_wr_en_i), .wr_row_i(b15_wr_row_i), .wr_data_i(b15_wr_data_i), .scrub_wr_i(b15_scrub_wr_i), .scrub_data_i(b15_scrub_data_i), .clear_i(b15_clear_i), .clear_row_i(b15_clear_row_i), .ram_wr_en_o(b15_ram_wr_en_o), .ram_wr_addr_o(b15_ram_wr_addr_o), .ram_wr_data_o(b15_ram_wr_data_o), .ram_rd_en_o(b15_ram_rd_en_o), .ram_rd_addr_o(b15_ram_rd_addr_o), .ram_rd_data_i(b15_ram_rd_data_i), .rd_data_o(b15_rd_data_o), .rd_poison_o(b15_rd_poison_o), .rd_single_o(b15_rd_single_o), .rd_double_o(b15_rd_double_o), .wr_hit_o(b15_wr_hit_o));
  vz_spad_bank_11 u_b11 (.clk_i(clk_i), .rst_ni(rst_ni), .rd_gnt_i(b11_rd_gnt_i), .rd_en_i(b11_rd_en_i), .rd_row_i(b11_rd_row_i), .scrub_rd_i(b11_scrub_rd_i), .scrub_row_i(b11_scrub_row_i), .wr_gnt_i(b11_wr_gnt_i), .wr_en_i(b11_wr_en_i), .wr_row_i(b11_wr_row_i), .wr_data_i(b11_wr_data_i), .scrub_wr_i(b11_scrub_wr_i), .scrub_data_i(b11_scrub_data_i), .clear_i(b11_clear_i), .clear_row_i(b11_clear_row_i), .ram_wr_en_o(b11_ram_wr_en_o), .ram_wr_addr_o(b11_ram_wr_addr_o), .ram_wr_data_o(b11_ram_wr_data_o), .ram_rd_en_o(b11_ram_rd_en_o), .ram_rd_addr_o(b11_ram_rd_addr_o), .ram_rd_data_i(b11_ram_rd_data_i), .rd_data_o(b11_rd_data_o), .rd_poison_o(b11_rd_poison_o), .rd_single_o(b11_rd_single_o), .rd_double_o(b11_rd_double_o), .wr_hit_o(b11_wr_hit_o));
endmodule
EOT
setundef -anyseq
prep -top m08_top

[gate]
read_slang --ignore-assertions -G AddrW=15 rtl/pkg/vz_pkg.sv rtl/common/vz_secded_enc.sv rtl/common/vz_secded_dec.sv build/eqy/M08/gate.sv --top vz_spad_bank
rename vz_spad_bank vz_spad_bank_15
read_slang --ignore-assertions -G AddrW=11 rtl/pkg/vz_pkg.sv rtl/common/vz_secded_enc.sv rtl/common/vz_secded_dec.sv build/eqy/M08/gate.sv --top vz_spad_bank
rename vz_spad_bank vz_spad_bank_11
read_verilog -sv <<EOT
module m08_top (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic [1:0] b15_rd_gnt_i,
  input  logic [1:0] b15_rd_en_i,
  input  logic [29:0] b15_rd_row_i,
  input  logic b15_scrub_rd_i,
  input  logic [14:0] b15_scrub_row_i,
  input  logic [1:0] b15_wr_gnt_i,
  input  logic [1:0] b15_wr_en_i,
  input  logic [29:0] b15_wr_row_i,
  input  logic [63:0] b15_wr_data_i,
  input  logic b15_scrub_wr_i,
  input  logic [31:0] b15_scrub_data_i,
  input  logic b15_clear_i,
  input  logic [14:0] b15_clear_row_i,
  output logic b15_ram_wr_en_o,
  output logic [14:0] b15_ram_wr_addr_o,
  output logic [38:0] b15_ram_wr_data_o,
  output logic b15_ram_rd_en_o,
  output logic [14:0] b15_ram_rd_addr_o,
  input  logic [38:0] b15_ram_rd_data_i,
  output logic [31:0] b15_rd_data_o,
  output logic [1:0] b15_rd_poison_o,
  output logic b15_rd_single_o,
  output logic b15_rd_double_o,
  output logic b15_wr_hit_o,
  input  logic [1:0] b11_rd_gnt_i,
  input  logic [1:0] b11_rd_en_i,
  input  logic [21:0] b11_rd_row_i,
  input  logic b11_scrub_rd_i,
  input  logic [10:0] b11_scrub_row_i,
  input  logic [1:0] b11_wr_gnt_i,
  input  logic [1:0] b11_wr_en_i,
  input  logic [21:0] b11_wr_row_i,
  input  logic [63:0] b11_wr_data_i,
  input  logic b11_scrub_wr_i,
  input  logic [31:0] b11_scrub_data_i,
  input  logic b11_clear_i,
  input  logic [10:0] b11_clear_row_i,
  output logic b11_ram_wr_en_o,
  output logic [10:0] b11_ram_wr_addr_o,
  output logic [38:0] b11_ram_wr_data_o,
  output logic b11_ram_rd_en_o,
  output logic [10:0] b11_ram_rd_addr_o,
  input  logic [38:0] b11_ram_rd_data_i,
  output logic [31:0] b11_rd_data_o,
  output logic [1:0] b11_rd_poison_o,
  output logic b11_rd_single_o,
  output logic b11_rd_double_o,
  output logic b11_wr_hit_o
);
  vz_spad_bank_15 u_b15 (.clk_i(clk_i), .rst_ni(rst_ni), .rd_gnt_i(b15_rd_gnt_i), .rd_en_i(b15_rd_en_i), .rd_row_i(b15_rd_row_i), .scrub_rd_i(b15_scrub_rd_i), .scrub_row_i(b15_scrub_row_i), .wr_gnt_i(b15_wr_gnt_i), .wr_en_i(b15_wr_en_i), .wr_row_i(b15_wr_row_i), .wr_data_i(b15_wr_data_i), .scrub_wr_i(b15_scrub_wr_i), .scrub_data_i(b15_scrub_data_i), .clear_i(b15_clear_i), .clear_row_i(b15_clear_row_i), .ram_wr_en_o(b15_ram_wr_en_o), .ram_wr_addr_o(b15_ram_wr_addr_o), .ram_wr_data_o(b15_ram_wr_data_o), .ram_rd_en_o(b15_ram_rd_en_o), .ram_rd_addr_o(b15_ram_rd_addr_o), .ram_rd_data_i(b15_ram_rd_data_i), .rd_data_o(b15_rd_data_o), .rd_poison_o(b15_rd_poison_o), .rd_single_o(b15_rd_single_o), .rd_double_o(b15_rd_double_o), .wr_hit_o(b15_wr_hit_o));
  vz_spad_bank_11 u_b11 (.clk_i(clk_i), .rst_ni(rst_ni), .rd_gnt_i(b11_rd_gnt_i), .rd_en_i(b11_rd_en_i), .rd_row_i(b11_rd_row_i), .scrub_rd_i(b11_scrub_rd_i), .scrub_row_i(b11_scrub_row_i), .wr_gnt_i(b11_wr_gnt_i), .wr_en_i(b11_wr_en_i), .wr_row_i(b11_wr_row_i), .wr_data_i(b11_wr_data_i), .scrub_wr_i(b11_scrub_wr_i), .scrub_data_i(b11_scrub_data_i), .clear_i(b11_clear_i), .clear_row_i(b11_clear_row_i), .ram_wr_en_o(b11_ram_wr_en_o), .ram_wr_addr_o(b11_ram_wr_addr_o), .ram_wr_data_o(b11_ram_wr_data_o), .ram_rd_en_o(b11_ram_rd_en_o), .ram_rd_addr_o(b11_ram_rd_addr_o), .ram_rd_data_i(b11_ram_rd_data_i), .rd_data_o(b11_rd_data_o), .rd_poison_o(b11_rd_poison_o), .rd_single_o(b11_rd_single_o), .rd_double_o(b11_rd_double_o), .wr_hit_o(b11_wr_hit_o));
endmodule
EOT
setundef -anyseq
prep -top m08_top

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
