// =============================================================================
// vz_spad_bank.sv : one bank slice with port muxes and SECDED
// =============================================================================

module vz_spad_bank
  import vz_pkg::*;
#(
  parameter int unsigned NumRdClients = 2,
  parameter int unsigned NumWrClients = 2,
  parameter int unsigned AddrW        = 15
) (
  input logic clk_i,
  input logic rst_ni,

  // read requests in the grant cycle
  input logic [NumRdClients-1:0]            rd_gnt_i,
  input logic [NumRdClients-1:0]            rd_en_i,
  input logic [NumRdClients-1:0][AddrW-1:0] rd_row_i,
  input logic                               scrub_rd_i,
  input logic [       AddrW-1:0]            scrub_row_i,

  // write requests in the grant cycle
  input logic [NumWrClients-1:0]            wr_gnt_i,
  input logic [NumWrClients-1:0]            wr_en_i,
  input logic [NumWrClients-1:0][AddrW-1:0] wr_row_i,
  input logic [NumWrClients-1:0][WordW-1:0] wr_data_i,
  input logic                               scrub_wr_i,
  input logic [       WordW-1:0]            scrub_data_i,

  // clear sweep, applied in the same cycle
  input logic             clear_i,
  input logic [AddrW-1:0] clear_row_i,

  // RAM ports
  output logic             ram_wr_en_o,
  output logic [AddrW-1:0] ram_wr_addr_o,
  output logic [CodeW-1:0] ram_wr_data_o,
  output logic             ram_rd_en_o,
  output logic [AddrW-1:0] ram_rd_addr_o,
  input  logic [CodeW-1:0] ram_rd_data_i,

  // decoded read, SpadRdLatency cycles after the grant
  output logic [       WordW-1:0] rd_data_o,
  output logic [NumRdClients-1:0] rd_poison_o,
  output logic                    rd_single_o,
  output logic                    rd_double_o,

  // client write to the scrub row in the RAM cycle
  output logic wr_hit_o
);

  // ===========================================================================
  // Granted requests
  // ===========================================================================

  logic [NumRdClients-1:0]            rd_sel_q;
  logic [NumRdClients-1:0][AddrW-1:0] rd_row_q;
  logic                               scrub_rd_q;
  logic [NumWrClients-1:0]            wr_sel_q;
  logic [NumWrClients-1:0][AddrW-1:0] wr_row_q;
  logic [NumWrClients-1:0][WordW-1:0] wr_data_q;
  logic                               scrub_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_sel_q   <= '0;
      scrub_rd_q <= 1'b0;
      wr_sel_q   <= '0;
      scrub_wr_q <= 1'b0;
    end else begin
      rd_sel_q   <= rd_gnt_i & rd_en_i;
      scrub_rd_q <= scrub_rd_i;
      wr_sel_q   <= wr_gnt_i & wr_en_i;
      scrub_wr_q <= scrub_wr_i;
    end
  end

  // row and data flops load only for a granted bank
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumRdClients; c++) begin
      if (rd_gnt_i[c] && rd_en_i[c]) begin
        rd_row_q[c] <= rd_row_i[c];
      end
    end
    for (int c = 0; c < NumWrClients; c++) begin
      if (wr_gnt_i[c] && wr_en_i[c]) begin
        wr_row_q[c]  <= wr_row_i[c];
        wr_data_q[c] <= wr_data_i[c];
      end
    end
  end

  // ===========================================================================
  // Read port mux
  // ===========================================================================

  // selects are one-hot, the arbiters never give a bank to two sources
  always_comb begin
    ram_rd_en_o   = scrub_rd_q;
    ram_rd_addr_o = scrub_rd_q ? scrub_row_i : '0;
    for (int c = 0; c < NumRdClients; c++) begin
      ram_rd_en_o |= rd_sel_q[c];
      ram_rd_addr_o |= rd_sel_q[c] ? rd_row_q[c] : '0;
    end
  end

  // ===========================================================================
  // Write port mux and encoder
  // ===========================================================================

  logic             client_wr;
  logic [AddrW-1:0] client_wr_row;
  logic [WordW-1:0] client_wr_data;
  logic [WordW-1:0] wr_word;

  always_comb begin
    client_wr      = 1'b0;
    client_wr_row  = '0;
    client_wr_data = '0;
    for (int c = 0; c < NumWrClients; c++) begin
      client_wr |= wr_sel_q[c];
      client_wr_row |= wr_sel_q[c] ? wr_row_q[c] : '0;
      client_wr_data |= wr_sel_q[c] ? wr_data_q[c] : '0;
    end
  end

  // the clear sweep writes zero data, which encodes to the all-zero codeword
  always_comb begin
    ram_wr_en_o   = client_wr || scrub_wr_q || clear_i;
    ram_wr_addr_o = client_wr_row;
    ram_wr_addr_o |= scrub_wr_q ? scrub_row_i : '0;
    ram_wr_addr_o |= clear_i ? clear_row_i : '0;
    wr_word = client_wr_data | (scrub_wr_q ? scrub_data_i : '0);
  end

  vz_secded_enc u_enc (
    .data_i(wr_word),
    .code_o(ram_wr_data_o)
  );

  assign wr_hit_o = client_wr && (client_wr_row == scrub_row_i);

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic [NumRdClients-1:0] rd_own_q2;
  logic                    rd_any_q2;
  logic [NumRdClients-1:0] rd_own_q3;
  logic [       WordW-1:0] dec_data;
  logic                    dec_single;
  logic                    dec_double;
  logic [       WordW-1:0] rd_data_q3;
  logic                    rd_single_q3;
  logic                    rd_double_q3;

  vz_secded_dec u_dec (
    .code_i  (ram_rd_data_i),
    .data_o  (dec_data),
    .single_o(dec_single),
    .double_o(dec_double)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_own_q2    <= '0;
      rd_any_q2    <= 1'b0;
      rd_own_q3    <= '0;
      rd_single_q3 <= 1'b0;
      rd_double_q3 <= 1'b0;
    end else begin
      rd_own_q2    <= rd_sel_q;
      rd_any_q2    <= ram_rd_en_o;
      rd_own_q3    <= rd_own_q2;
      rd_single_q3 <= rd_any_q2 && dec_single;
      rd_double_q3 <= rd_any_q2 && dec_double;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_any_q2) begin
      rd_data_q3 <= dec_data;
    end
  end

  assign rd_data_o   = rd_data_q3;
  assign rd_poison_o = rd_double_q3 ? rd_own_q3 : '0;
  assign rd_single_o = rd_single_q3;
  assign rd_double_o = rd_double_q3;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_rd_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({rd_sel_q, scrub_rd_q}));
  a_wr_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {wr_sel_q, scrub_wr_q, clear_i}
  ));
  a_single_double :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_single_q3 && rd_double_q3));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
