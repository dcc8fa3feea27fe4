// =============================================================================
// vz_bcu_const.sv : SECDED constant RAM of the basis conversion unit
// =============================================================================

// Word w of a block sits in bank w[3:0], row w[11:4], so a beat fills one
// row of all sixteen banks. Reads take one word per cycle and return the
// corrected word two cycles later.
module vz_bcu_const
  import vz_pkg::*;
  import vz_bcu_pkg::*;
#(
  parameter type tag_t = logic
) (
  input logic clk_i,
  input logic rst_ni,

  // beats of the block
  input logic                  wr_valid_i,
  input logic [ConstBeatW-1:0] wr_beat_i,
  input logic [  AxiDataW-1:0] wr_data_i,

  // word reads
  input  logic                  rd_valid_i,
  input  logic [ConstAddrW-1:0] rd_addr_i,
  input  tag_t                  rd_tag_i,
  output logic                  rd_valid_o,
  output logic [     WordW-1:0] rd_data_o,
  output logic                  rd_double_o,
  output logic [ConstAddrW-1:0] rd_addr_o,
  output tag_t                  rd_tag_o,

  output logic [7:0] ecc_corr_o
);

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [ConstBanks-1:0][CodeW-1:0] bank_data;
  logic [ConstBanks-1:0]            bank_rd;

  for (genvar b = 0; b < ConstBanks; b++) begin : gen_bank
    logic [CodeW-1:0] code;

    vz_secded_enc u_enc (
      .data_i(wr_data_i[b*WordW+:WordW]),
      .code_o(code)
    );

    assign bank_rd[b] = rd_valid_i && (rd_addr_i[ConstBankW-1:0] == ConstBankW'(b));

    vz_ram_1r1w #(
      .Depth(ConstRows),
      .Width(CodeW)
    ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_valid_i),
      .wr_addr_i(wr_beat_i),
      .wr_data_i(code),
      .rd_en_i  (bank_rd[b]),
      .rd_addr_i(rd_addr_i[ConstAddrW-1:ConstBankW]),
      .rd_data_o(bank_data[b])
    );
  end

  // ===========================================================================
  // Select and decode
  // ===========================================================================

  logic                  sel_valid_q;
  logic [ConstAddrW-1:0] sel_addr_q;
  tag_t                  sel_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
    end else begin
      sel_valid_q <= rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      sel_addr_q <= rd_addr_i;
      sel_tag_q  <= rd_tag_i;
    end
  end

  logic [WordW-1:0] dec_data;
  logic             dec_single;
  logic             dec_double;

  vz_secded_dec u_dec (
    .code_i  (bank_data[sel_addr_q[ConstBankW-1:0]]),
    .data_o  (dec_data),
    .single_o(dec_single),
    .double_o(dec_double)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_o  <= 1'b0;
      rd_double_o <= 1'b0;
      ecc_corr_o  <= '0;
    end else begin
      rd_valid_o  <= sel_valid_q;
      rd_double_o <= sel_valid_q && dec_double;
      ecc_corr_o  <= 8'(sel_valid_q && dec_single);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_valid_q) begin
      rd_data_o <= dec_data;
      rd_addr_o <= sel_addr_q;
      rd_tag_o  <= sel_tag_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({wr_valid_i, rd_valid_i}));

  a_beat_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i |-> (32'(wr_beat_i) < ConstRows));

  a_read_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> ##2 rd_valid_o);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
