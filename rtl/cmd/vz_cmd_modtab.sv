// =============================================================================
// vz_cmd_modtab.sv : SECDED modulus table with six lookup ports
// =============================================================================

module vz_cmd_modtab
  import vz_pkg::*;
  import vz_cmd_pkg::*;
#(
  parameter int unsigned NumPorts = NumExec
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // unit lookups
  input  mod_rd_req_t [NumPorts-1:0]             rd_req_i,
  output mod_rd_rsp_t [NumPorts-1:0]             rd_rsp_o,
  input  seed_ded_t                              seed_ded_i,

  // register access
  input  logic        [ModIdxW-1:0]              apb_sel_i,
  output mod_entry_t                             apb_rdata_o,
  input  mod_wr_t                                wr_i,

  // validation view: entry usable at log N = LogNMin + i
  output logic        [NumModuli-1:0][NumLogN-1:0] logn_ok_o,
  output logic        [7:0]                      ecc_corr_o
);

  // ===========================================================================
  // Storage
  // ===========================================================================

  // The third word packs mu bit 32, K and MAX_LOG_N. Its upper data bits are
  // always zero, so only its low data bits and the check bits are held.
  // verilog_format: off
  localparam int unsigned CfgDataW = 1 + 6 + LogNW;
  localparam int unsigned CfgCodeW = CfgDataW + CheckW;
  // verilog_format: on

  typedef struct packed {
    logic [CfgCodeW-1:0] cfg;
    logic [CodeW-1:0]    mu;
    logic [CodeW-1:0]    q;
  } mod_code_t;

  typedef struct packed {
    logic [LogNW-1:0] max_log_n;
    logic [5:0]       k;
    logic             mu_hi;
  } mod_cfg_t;

  mod_code_t [NumModuli-1:0]              code_q;
  logic      [NumModuli-1:0]              valid_q;
  logic      [NumModuli-1:0][NumLogN-1:0] logn_q;

  function automatic logic [CodeW-1:0] cfg_expand(input logic [CfgCodeW-1:0] c);
    return {c[CfgCodeW-1:CfgDataW], (WordW - CfgDataW)'(0), c[CfgDataW-1:0]};
  endfunction

  // ===========================================================================
  // Entry decoders
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned NumRd = NumPorts + 2;
  localparam int unsigned RdApb = NumPorts;
  localparam int unsigned RdWr  = NumPorts + 1;
  // verilog_format: on

  logic [NumRd-1:0][ModIdxW-1:0] rd_index;
  logic [NumRd-1:0]              rd_in_range;
  mod_code_t [NumRd-1:0]         rd_code;
  logic [NumRd-1:0][2:0][WordW-1:0] rd_word;
  logic [NumRd-1:0][2:0]         rd_single;
  logic [NumRd-1:0][2:0]         rd_double;
  mod_entry_t [NumRd-1:0]        rd_entry;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_index
    assign rd_index[p] = rd_req_i[p].index;
  end
  assign rd_index[RdApb] = apb_sel_i;
  assign rd_index[RdWr]  = wr_i.index;

  for (genvar r = 0; r < NumRd; r++) begin : g_rd
    mod_cfg_t cfg;

    assign rd_in_range[r] = (32'(rd_index[r]) < NumModuli);
    assign rd_code[r]     = rd_in_range[r] ? code_q[rd_index[r]] : '0;

    vz_secded_dec u_dec_q (
      .code_i   (rd_code[r].q),
      .data_o   (rd_word[r][0]),
      .single_o (rd_single[r][0]),
      .double_o (rd_double[r][0])
    );

    vz_secded_dec u_dec_mu (
      .code_i   (rd_code[r].mu),
      .data_o   (rd_word[r][1]),
      .single_o (rd_single[r][1]),
      .double_o (rd_double[r][1])
    );

    vz_secded_dec u_dec_cfg (
      .code_i   (cfg_expand(rd_code[r].cfg)),
      .data_o   (rd_word[r][2]),
      .single_o (rd_single[r][2]),
      .double_o (rd_double[r][2])
    );

    assign cfg = mod_cfg_t'(rd_word[r][2][CfgDataW-1:0]);

    always_comb begin
      rd_entry[r]           = '0;
      rd_entry[r].q         = rd_word[r][0];
      rd_entry[r].mu        = {cfg.mu_hi, rd_word[r][1]};
      rd_entry[r].k         = cfg.k;
      rd_entry[r].max_log_n = cfg.max_log_n;
      rd_entry[r].valid     = rd_in_range[r] && valid_q[rd_index[r]];
    end
  end

  // ===========================================================================
  // Lookup responses
  // ===========================================================================

  mod_rd_rsp_t [NumPorts-1:0] rsp_q;
  logic [7:0]                 corr_sum;
  logic [7:0]                 corr_q;

  always_comb begin
    corr_sum = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (rd_req_i[p].valid) begin
        for (int w = 0; w < 3; w++) begin
          corr_sum = corr_sum + 8'(rd_single[p][w]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q  <= '0;
      corr_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        rsp_q[p].valid <= rd_req_i[p].valid;
        rsp_q[p].ded   <= rd_req_i[p].valid && (|rd_double[p]);
        rsp_q[p].entry <= rd_entry[p];
      end
      corr_q <= corr_sum;
    end
  end

  assign rd_rsp_o    = rsp_q;
  assign ecc_corr_o  = corr_q;
  assign apb_rdata_o = rd_entry[RdApb];

  // ===========================================================================
  // Register writes
  // ===========================================================================

  mod_cfg_t            wr_cfg;
  logic [WordW-1:0]    wr_data;
  logic [CodeW-1:0]    wr_code;
  logic [NumLogN-1:0]  wr_logn;

  // the packed word is rewritten from its corrected contents
  always_comb begin
    wr_cfg  = mod_cfg_t'(rd_word[RdWr][2][CfgDataW-1:0]);
    wr_data = wr_i.data;
    case (wr_i.field)
      ModFieldMuHi: begin
        wr_cfg.mu_hi = wr_i.data[0];
        wr_data      = WordW'(wr_cfg);
      end
      ModFieldCfg: begin
        wr_cfg.k         = wr_i.data[5:0];
        wr_cfg.max_log_n = wr_i.data[12:8];
        wr_data          = WordW'(wr_cfg);
      end
      default: ;
    endcase
    for (int i = 0; i < NumLogN; i++) begin
      wr_logn[i] = (wr_i.data[12:8] >= LogNW'(LogNMin + i));
    end
  end

  vz_secded_enc u_enc (
    .data_i (wr_data),
    .code_o (wr_code)
  );

  // table words are data, only VALID and the validation view are reset
  always_ff @(posedge clk_i) begin
    if (wr_i.valid && rd_in_range[RdWr]) begin
      case (wr_i.field)
        ModFieldQ:    code_q[wr_i.index].q  <= wr_code;
        ModFieldMuLo: code_q[wr_i.index].mu <= wr_code;
        default: begin
          code_q[wr_i.index].cfg <= {wr_code[CodeW-1:WordW], wr_code[CfgDataW-1:0]};
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      logn_q  <= '0;
    end else begin
      if (wr_i.valid && rd_in_range[RdWr] && (wr_i.field == ModFieldCfg)) begin
        valid_q[wr_i.index] <= wr_i.data[16];
        logn_q[wr_i.index]  <= wr_logn;
      end
      // an uncorrected seed error wins over a MOD_CFG write in the same cycle
      if (seed_ded_i.valid && (32'(seed_ded_i.index) < NumModuli)) begin
        valid_q[seed_ded_i.index] <= 1'b0;
      end
    end
  end

  for (genvar m = 0; m < NumModuli; m++) begin : g_logn_ok
    assign logn_ok_o[m] = valid_q[m] ? logn_q[m] : '0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_rsp_follows: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_i[0].valid |=> rd_rsp_o[0].valid);

  a_rsp_no_x: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(rd_rsp_o[0].valid));

  a_wr_index: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_i.valid |-> rd_in_range[RdWr]);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
