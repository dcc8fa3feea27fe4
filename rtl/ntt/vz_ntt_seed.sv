// =============================================================================
// vz_ntt_seed.sv : SECDED seed table of all moduli
// =============================================================================

module vz_ntt_seed
  import vz_pkg::*;
  import vz_ntt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // host writes
  input seed_wr_t seed_wr_i,

  // table reads, data two cycles later
  input logic                 rd_valid_i,
  input logic [SeedAddrW-1:0] rd_addr_i,
  input logic [ TabAddrW-1:0] rd_tag_i,

  output logic                 rd_valid_o,
  output logic [    WordW-1:0] rd_data_o,
  output logic                 rd_double_o,
  output logic [SeedAddrW-1:0] rd_addr_o,
  output logic [ TabAddrW-1:0] rd_tag_o,

  output logic [7:0] ecc_corr_o
);

  localparam int unsigned Depth = NumModuli * SeedWords;

  // ===========================================================================
  // Storage
  // ===========================================================================

  // Host writes are encoded and registered before they reach the table,
  // whose every macro takes the write data. A read in the cycle after a
  // write therefore still returns the old word.
  logic                 wr_en;
  logic [    CodeW-1:0] wr_code;
  logic                 wr_en_q;
  logic [SeedAddrW-1:0] wr_addr_q;
  logic [    CodeW-1:0] wr_code_q;
  logic [    CodeW-1:0] rd_code;

  assign wr_en = seed_wr_i.valid && (32'(seed_wr_i.addr) < Depth);

  vz_secded_enc u_enc (
    .data_i(seed_wr_i.data),
    .code_o(wr_code)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= wr_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_en) begin
      wr_addr_q <= seed_wr_i.addr;
      wr_code_q <= wr_code;
    end
  end

  vz_ram_1r1w #(
    .Depth(Depth),
    .Width(CodeW)
  ) u_ram (
    .clk_i    (clk_i),
    .wr_en_i  (wr_en_q),
    .wr_addr_i(wr_addr_q),
    .wr_data_i(wr_code_q),
    .rd_en_i  (rd_valid_i),
    .rd_addr_i(rd_addr_i),
    .rd_data_o(rd_code)
  );

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic                 ram_valid_q;
  logic [SeedAddrW-1:0] ram_addr_q;
  logic [ TabAddrW-1:0] ram_tag_q;
  logic [    WordW-1:0] dec_data;
  logic                 dec_single;
  logic                 dec_double;

  vz_secded_dec u_dec (
    .code_i  (rd_code),
    .data_o  (dec_data),
    .single_o(dec_single),
    .double_o(dec_double)
  );

  logic                 out_valid_q;
  logic                 out_single_q;
  logic                 out_double_q;
  logic [    WordW-1:0] out_data_q;
  logic [SeedAddrW-1:0] out_addr_q;
  logic [ TabAddrW-1:0] out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_valid_q  <= 1'b0;
      out_valid_q  <= 1'b0;
      out_single_q <= 1'b0;
      out_double_q <= 1'b0;
    end else begin
      ram_valid_q  <= rd_valid_i;
      out_valid_q  <= ram_valid_q;
      out_single_q <= ram_valid_q && dec_single;
      out_double_q <= ram_valid_q && dec_double;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      ram_addr_q <= rd_addr_i;
      ram_tag_q  <= rd_tag_i;
    end
    if (ram_valid_q) begin
      out_data_q <= dec_data;
      out_addr_q <= ram_addr_q;
      out_tag_q  <= ram_tag_q;
    end
  end

  assign rd_valid_o  = out_valid_q;
  assign rd_data_o   = out_data_q;
  assign rd_double_o = out_double_q;
  assign rd_addr_o   = out_addr_q;
  assign rd_tag_o    = out_tag_q;
  assign ecc_corr_o  = 8'(out_single_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rd_valid_i, seed_wr_i.valid}
  ));

  a_rd_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> 32'(rd_addr_i) < Depth);

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> ##2 rd_valid_o);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
