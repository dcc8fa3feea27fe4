// =============================================================================
// vz_bcu.sv : basis conversion unit
// =============================================================================

module vz_bcu
  import vz_pkg::*;
  // tied off until the unit is built
  /* verilator lint_off UNUSEDPARAM */
#(
  parameter vz_cfg_t Cfg = VzDefaultCfg
  /* verilator lint_on UNUSEDPARAM */
) (
  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk_i,
  input logic rst_ni,

  // steps and progress
  input  step_cmd_t               step_cmd_i,
  input  logic                    step_valid_i,
  output logic                    step_ready_o,
  output unit_prog_t              unit_prog_o,
  output prog_query_t             prog_query_o,
  input  logic        [LimbW-1:0] prog_count_i,
  output mod_rd_req_t             mod_rd_req_o,
  input  mod_rd_rsp_t             mod_rd_rsp_i,

  // job state and errors
  input  logic       [NumJobs-1:0] abort_mask_i,
  output logic       [NumJobs-1:0] busy_o,
  output err_event_t               err_event_o,

  // constant block and constant RAM
  output const_req_t        const_req_o,
  input  logic              const_req_ready_i,
  input  const_beat_t       const_beat_i,
  output logic        [7:0] ecc_corr_o,

  // scratchpad clients
  output spad_rd_req_t spad_rd_req_o,
  input  logic         spad_rd_gnt_i,
  input  spad_rd_rsp_t spad_rd_rsp_i,
  output spad_wr_req_t spad_wr_req_o,
  input  logic         spad_wr_gnt_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  assign step_ready_o  = 1'b0;
  assign unit_prog_o   = '0;
  assign prog_query_o  = '0;
  assign mod_rd_req_o  = '0;
  assign busy_o        = '0;
  assign err_event_o   = '0;
  assign spad_rd_req_o = '0;
  assign spad_wr_req_o = '0;
  assign const_req_o   = '0;
  assign ecc_corr_o    = '0;
endmodule
