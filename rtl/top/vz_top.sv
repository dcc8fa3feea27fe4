// =============================================================================
// vz_top.sv : Vierzon-FHE RNS polynomial engine top level
// =============================================================================

module vz_top
  import vz_pkg::*;
#(
  parameter vz_cfg_t Cfg       = VzDefaultCfg,
  parameter type     apb_req_t = vz_pkg::apb_req_t,
  parameter type     apb_rsp_t = vz_pkg::apb_rsp_t,
  parameter type     axi_req_t = vz_pkg::axi_req_t,
  parameter type     axi_rsp_t = vz_pkg::axi_rsp_t
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,

  input  apb_req_t                     apb_req_i,
  output apb_rsp_t                     apb_rsp_o,

  output axi_req_t [AxiPorts-1:0]      axi_req_o,
  input  axi_rsp_t [AxiPorts-1:0]      axi_rsp_i,

  output logic                         irq_o
);

  // compute clients of the scratchpad, in the order of their units
  localparam int unsigned NumCompute    = 4;
  localparam int unsigned SpadNtt       = 0;
  localparam int unsigned SpadVmu       = 1;
  localparam int unsigned SpadAut       = 2;
  localparam int unsigned SpadBcu       = 3;
  localparam int unsigned XferWaitBound = SpadYieldAfter + 1;
  localparam logic [NumExec-1:0] UnitPresent = NumExec'((1 << ExecLoad) | (1 << ExecStore) |
                                                        (1 << ExecNtt) | (1 << ExecVmu) |
                                                        (1 << ExecAut) | (1 << ExecBcu));

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n;

  vz_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // ===========================================================================
  // Interconnect signals
  // ===========================================================================

  // dispatch and progress
  step_cmd_t                     step_cmd;
  logic        [NumExec-1:0]     step_valid;
  logic        [NumExec-1:0]     step_ready;
  logic        [NumJobs-1:0]     store_room;
  unit_prog_t  [NumExec-1:0]     unit_prog;
  prog_query_t [NumExec-1:0]     prog_query;
  logic        [NumExec-1:0][LimbW-1:0] prog_count;

  // modulus table lookups
  mod_rd_req_t [NumExec-1:0]     mod_rd_req;
  mod_rd_rsp_t [NumExec-1:0]     mod_rd_rsp;

  // job state
  logic        [NumExec-1:0][NumJobs-1:0] unit_busy;
  logic        [NumJobs-1:0]     abort_mask;
  job_start_t                    job_start;
  close_req_t                    close_req;
  close_rsp_t                    close_rsp;
  retry_t                        job_retry;
  job_fault_t                    job_fault;
  logic        [NumJobs-1:0]     job_active;
  logic        [NumJobs-1:0]     job_progress;
  logic        [NumJobs-1:0]     load_refused;
  logic        [NumJobs-1:0]     store_refused;
  logic        [NumJobs-1:0]     store_turn_wait;

  // errors and counters
  err_event_t  [NumErrSrc-1:0]   err_event;
  logic        [NumEccSrc-1:0][7:0] ecc_corr;
  vz_regs_t                      regs;
  ctr_clear_t                    ctr_clear;
  integ_status_t                 integ_status;
  logic                          fault_pop;

  // descriptor and completion traffic
  desc_req_t                     desc_req;
  logic                          desc_req_ready;
  desc_beat_t                    desc_beat;
  cpl_req_t                      cpl_req;
  logic                          cpl_req_ready;
  cpl_rsp_t                      cpl_rsp;

  // key stream and constant blocks
  key_req_t                      key_req;
  logic                          key_req_ready;
  key_stat_t                     key_stat;
  key_rel_t                      key_rel;
  const_req_t  [NumConstDst-1:0] const_req;
  logic        [NumConstDst-1:0] const_req_ready;
  const_beat_t [NumConstDst-1:0] const_beat;

  // seed table
  seed_wr_t                      seed_wr;
  seed_ded_t                     seed_ded;

  // scratchpad clients
  spad_rd_req_t [NumCompute-1:0]   spad_rd_req;
  logic         [NumCompute-1:0]   spad_rd_gnt;
  spad_rd_rsp_t [NumCompute-1:0]   spad_rd_rsp;
  spad_wr_req_t [NumCompute-1:0]   spad_wr_req;
  logic         [NumCompute-1:0]   spad_wr_gnt;
  spad_rd_req_t                    store_rd_req;
  logic         [SpadGroups-1:0]   store_rd_gnt;
  logic                            store_rd_block;
  spad_rd_rsp_t                    store_rd_rsp;
  spad_wr_req_t                    load_wr_req;
  logic         [SpadGroups-1:0]   load_wr_gnt;
  logic                            spad_clear_done;

  // AXI channels
  axi_ax_t [AxiPorts-1:0] ar;
  logic    [AxiPorts-1:0] ar_valid;
  logic    [AxiPorts-1:0] ar_ready;
  axi_r_t  [AxiPorts-1:0] r;
  logic    [AxiPorts-1:0] r_valid;
  logic    [AxiPorts-1:0] r_ready;
  axi_ax_t [AxiPorts-1:0] aw;
  logic    [AxiPorts-1:0] aw_valid;
  logic    [AxiPorts-1:0] aw_ready;
  axi_w_t  [AxiPorts-1:0] w;
  logic    [AxiPorts-1:0] w_valid;
  logic    [AxiPorts-1:0] w_ready;
  axi_b_t  [AxiPorts-1:0] b;
  logic    [AxiPorts-1:0] b_valid;
  logic    [AxiPorts-1:0] b_ready;

  for (genvar p = 0; p < AxiPorts; p++) begin : g_axi
    always_comb begin
      axi_req_o[p]          = '0;
      axi_req_o[p].ar       = ar[p];
      axi_req_o[p].ar_valid = ar_valid[p];
      axi_req_o[p].r_ready  = r_ready[p];
      axi_req_o[p].aw       = aw[p];
      axi_req_o[p].aw_valid = aw_valid[p];
      axi_req_o[p].w        = w[p];
      axi_req_o[p].w_valid  = w_valid[p];
      axi_req_o[p].b_ready  = b_ready[p];
    end
    assign ar_ready[p] = axi_rsp_i[p].ar_ready;
    assign r[p]        = axi_rsp_i[p].r;
    assign r_valid[p]  = axi_rsp_i[p].r_valid;
    assign aw_ready[p] = axi_rsp_i[p].aw_ready;
    assign w_ready[p]  = axi_rsp_i[p].w_ready;
    assign b[p]        = axi_rsp_i[p].b;
    assign b_valid[p]  = axi_rsp_i[p].b_valid;
  end

  // ===========================================================================
  // Command processor
  // ===========================================================================

  vz_cmd #(
    .Cfg         (Cfg),
    .UnitPresent (UnitPresent),
    .apb_req_t   (apb_req_t),
    .apb_rsp_t   (apb_rsp_t)
  ) u_cmd (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .apb_req_i        (apb_req_i),
    .apb_rsp_o        (apb_rsp_o),
    .irq_o            (irq_o),
    .regs_o           (regs),
    .ctr_clear_o      (ctr_clear),
    .fault_pop_o      (fault_pop),
    .integ_status_i   (integ_status),
    .desc_req_o       (desc_req),
    .desc_req_ready_i (desc_req_ready),
    .desc_beat_i      (desc_beat),
    .cpl_req_o        (cpl_req),
    .cpl_req_ready_i  (cpl_req_ready),
    .cpl_rsp_i        (cpl_rsp),
    .step_cmd_o       (step_cmd),
    .step_valid_o     (step_valid),
    .step_ready_i     (step_ready),
    .store_room_i     (store_room),
    .unit_prog_i      (unit_prog),
    .prog_query_i     (prog_query),
    .prog_count_o     (prog_count),
    .mod_rd_req_i     (mod_rd_req),
    .mod_rd_rsp_o     (mod_rd_rsp),
    .seed_wr_o        (seed_wr),
    .seed_ded_i       (seed_ded),
    .spad_clear_done_i (spad_clear_done),
    .unit_busy_i      (unit_busy),
    .abort_mask_i     (abort_mask),
    .job_start_o      (job_start),
    .close_req_o      (close_req),
    .close_rsp_i      (close_rsp),
    .job_retry_i      (job_retry),
    .job_fault_i      (job_fault),
    .job_active_o     (job_active),
    .job_progress_o   (job_progress),
    .desc_err_o       (err_event[ErrCmd]),
    .cpl_err_o        (err_event[ErrCpl]),
    .ecc_corr_o       (ecc_corr[EccMod])
  );

  // ===========================================================================
  // Load engine
  // ===========================================================================

  vz_load #(
    .Cfg           (Cfg),
    .XferWaitBound (XferWaitBound)
  ) u_load (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .step_cmd_i       (step_cmd),
    .step_valid_i     (step_valid[ExecLoad]),
    .step_ready_o     (step_ready[ExecLoad]),
    .unit_prog_o      (unit_prog[ExecLoad]),
    .prog_query_o     (prog_query[ExecLoad]),
    .prog_count_i     (prog_count[ExecLoad]),
    .mod_rd_req_o     (mod_rd_req[ExecLoad]),
    .mod_rd_rsp_i     (mod_rd_rsp[ExecLoad]),
    .abort_mask_i     (abort_mask),
    .busy_o           (unit_busy[ExecLoad]),
    .err_event_o      (err_event[ErrLoad]),
    .desc_req_i       (desc_req),
    .desc_req_ready_o (desc_req_ready),
    .desc_beat_o      (desc_beat),
    .key_req_i        (key_req),
    .key_req_ready_o  (key_req_ready),
    .key_stat_o       (key_stat),
    .key_rel_i        (key_rel),
    .const_req_i      (const_req),
    .const_req_ready_o (const_req_ready),
    .const_beat_o     (const_beat),
    .spad_wr_req_o    (load_wr_req),
    .spad_wr_gnt_i    (load_wr_gnt),
    .xfer_refused_o   (load_refused),
    .ar_o             (ar),
    .ar_valid_o       (ar_valid),
    .ar_ready_i       (ar_ready),
    .r_i              (r),
    .r_valid_i        (r_valid),
    .r_ready_o        (r_ready)
  );

  // ===========================================================================
  // Store engine
  // ===========================================================================

  vz_store #(
    .Cfg           (Cfg),
    .XferWaitBound (XferWaitBound)
  ) u_store (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .step_cmd_i      (step_cmd),
    .step_valid_i    (step_valid[ExecStore]),
    .step_ready_o    (step_ready[ExecStore]),
    .step_room_o     (store_room),
    .unit_prog_o     (unit_prog[ExecStore]),
    .prog_query_o    (prog_query[ExecStore]),
    .prog_count_i    (prog_count[ExecStore]),
    .mod_rd_req_o    (mod_rd_req[ExecStore]),
    .mod_rd_rsp_i    (mod_rd_rsp[ExecStore]),
    .abort_mask_i    (abort_mask),
    .busy_o          (unit_busy[ExecStore]),
    .err_event_o     (err_event[ErrStore]),
    .cpl_req_i       (cpl_req),
    .cpl_req_ready_o (cpl_req_ready),
    .cpl_rsp_o       (cpl_rsp),
    .spad_rd_req_o   (store_rd_req),
    .spad_rd_gnt_i   (store_rd_gnt),
    .spad_rd_block_i (store_rd_block),
    .spad_rd_rsp_i   (store_rd_rsp),
    .xfer_refused_o  (store_refused),
    .turn_wait_o     (store_turn_wait),
    .aw_o            (aw),
    .aw_valid_o      (aw_valid),
    .aw_ready_i      (aw_ready),
    .w_o             (w),
    .w_valid_o       (w_valid),
    .w_ready_i       (w_ready),
    .b_i             (b),
    .b_valid_i       (b_valid),
    .b_ready_o       (b_ready)
  );

  // ===========================================================================
  // Scratchpad
  // ===========================================================================

  vz_spad #(
    .Cfg           (Cfg),
    .NumRdCompute  (NumCompute),
    .NumWrCompute  (NumCompute),
    .XferWaitBound (XferWaitBound)
  ) u_spad (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .regs_i          (regs),
    .rd_req_i        (spad_rd_req),
    .rd_gnt_o        (spad_rd_gnt),
    .rd_rsp_o        (spad_rd_rsp),
    .wr_req_i        (spad_wr_req),
    .wr_gnt_o        (spad_wr_gnt),
    .xfer_rd_req_i   (store_rd_req),
    .xfer_rd_gnt_o   (store_rd_gnt),
    .xfer_rd_block_o (store_rd_block),
    .xfer_rd_rsp_o   (store_rd_rsp),
    .xfer_wr_req_i   (load_wr_req),
    .xfer_wr_gnt_o   (load_wr_gnt),
    .clear_done_o    (spad_clear_done),
    .ecc_corr_o      (ecc_corr[EccSpad]),
    .err_event_o     (err_event[ErrSpad])
  );

  // ===========================================================================
  // NTT unit
  // ===========================================================================

  vz_ntt #(
    .Cfg (Cfg)
  ) u_ntt (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .step_cmd_i    (step_cmd),
    .step_valid_i  (step_valid[ExecNtt]),
    .step_ready_o  (step_ready[ExecNtt]),
    .unit_prog_o   (unit_prog[ExecNtt]),
    .prog_query_o  (prog_query[ExecNtt]),
    .prog_count_i  (prog_count[ExecNtt]),
    .mod_rd_req_o  (mod_rd_req[ExecNtt]),
    .mod_rd_rsp_i  (mod_rd_rsp[ExecNtt]),
    .abort_mask_i  (abort_mask),
    .busy_o        (unit_busy[ExecNtt]),
    .err_event_o   (err_event[ErrNtt]),
    .seed_wr_i     (seed_wr),
    .seed_ded_o    (seed_ded),
    .ecc_corr_o    (ecc_corr[EccSeed]),
    .spad_rd_req_o (spad_rd_req[SpadNtt]),
    .spad_rd_gnt_i (spad_rd_gnt[SpadNtt]),
    .spad_rd_rsp_i (spad_rd_rsp[SpadNtt]),
    .spad_wr_req_o (spad_wr_req[SpadNtt]),
    .spad_wr_gnt_i (spad_wr_gnt[SpadNtt])
  );

  // ===========================================================================
  // Modular vector unit
  // ===========================================================================

  vz_vmu #(
    .Cfg (Cfg)
  ) u_vmu (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .step_cmd_i        (step_cmd),
    .step_valid_i      (step_valid[ExecVmu]),
    .step_ready_o      (step_ready[ExecVmu]),
    .unit_prog_o       (unit_prog[ExecVmu]),
    .prog_query_o      (prog_query[ExecVmu]),
    .prog_count_i      (prog_count[ExecVmu]),
    .mod_rd_req_o      (mod_rd_req[ExecVmu]),
    .mod_rd_rsp_i      (mod_rd_rsp[ExecVmu]),
    .abort_mask_i      (abort_mask),
    .busy_o            (unit_busy[ExecVmu]),
    .err_event_o       (err_event[ErrVmu]),
    .key_req_o         (key_req),
    .key_req_ready_i   (key_req_ready),
    .key_stat_i        (key_stat),
    .key_rel_o         (key_rel),
    .const_req_o       (const_req[ConstVmu]),
    .const_req_ready_i (const_req_ready[ConstVmu]),
    .const_beat_i      (const_beat[ConstVmu]),
    .spad_rd_req_o     (spad_rd_req[SpadVmu]),
    .spad_rd_gnt_i     (spad_rd_gnt[SpadVmu]),
    .spad_rd_rsp_i     (spad_rd_rsp[SpadVmu]),
    .spad_wr_req_o     (spad_wr_req[SpadVmu]),
    .spad_wr_gnt_i     (spad_wr_gnt[SpadVmu])
  );

  // ===========================================================================
  // Automorphism unit
  // ===========================================================================

  vz_aut #(
    .Cfg (Cfg)
  ) u_aut (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .step_cmd_i    (step_cmd),
    .step_valid_i  (step_valid[ExecAut]),
    .step_ready_o  (step_ready[ExecAut]),
    .unit_prog_o   (unit_prog[ExecAut]),
    .prog_query_o  (prog_query[ExecAut]),
    .prog_count_i  (prog_count[ExecAut]),
    .mod_rd_req_o  (mod_rd_req[ExecAut]),
    .mod_rd_rsp_i  (mod_rd_rsp[ExecAut]),
    .abort_mask_i  (abort_mask),
    .busy_o        (unit_busy[ExecAut]),
    .err_event_o   (err_event[ErrAut]),
    .spad_rd_req_o (spad_rd_req[SpadAut]),
    .spad_rd_gnt_i (spad_rd_gnt[SpadAut]),
    .spad_rd_rsp_i (spad_rd_rsp[SpadAut]),
    .spad_wr_req_o (spad_wr_req[SpadAut]),
    .spad_wr_gnt_i (spad_wr_gnt[SpadAut])
  );

  // ===========================================================================
  // Basis conversion unit
  // ===========================================================================

  vz_bcu #(
    .Cfg (Cfg)
  ) u_bcu (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .step_cmd_i        (step_cmd),
    .step_valid_i      (step_valid[ExecBcu]),
    .step_ready_o      (step_ready[ExecBcu]),
    .unit_prog_o       (unit_prog[ExecBcu]),
    .prog_query_o      (prog_query[ExecBcu]),
    .prog_count_i      (prog_count[ExecBcu]),
    .mod_rd_req_o      (mod_rd_req[ExecBcu]),
    .mod_rd_rsp_i      (mod_rd_rsp[ExecBcu]),
    .abort_mask_i      (abort_mask),
    .busy_o            (unit_busy[ExecBcu]),
    .err_event_o       (err_event[ErrBcu]),
    .const_req_o       (const_req[ConstBcu]),
    .const_req_ready_i (const_req_ready[ConstBcu]),
    .const_beat_i      (const_beat[ConstBcu]),
    .ecc_corr_o        (ecc_corr[EccConst]),
    .spad_rd_req_o     (spad_rd_req[SpadBcu]),
    .spad_rd_gnt_i     (spad_rd_gnt[SpadBcu]),
    .spad_rd_rsp_i     (spad_rd_rsp[SpadBcu]),
    .spad_wr_req_o     (spad_wr_req[SpadBcu]),
    .spad_wr_gnt_i     (spad_wr_gnt[SpadBcu])
  );

  // ===========================================================================
  // Integrity unit
  // ===========================================================================

  vz_integrity #(
    .Cfg (Cfg)
  ) u_integrity (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .regs_i         (regs),
    .ctr_clear_i    (ctr_clear),
    .fault_pop_i    (fault_pop),
    .status_o       (integ_status),
    .err_event_i    (err_event),
    .ecc_corr_i     (ecc_corr),
    .job_start_i    (job_start),
    .job_active_i   (job_active),
    .job_progress_i (job_progress),
    .xfer_refused_i (load_refused | store_refused),
    .turn_wait_i    (store_turn_wait),
    .unit_busy_i    (unit_busy),
    .abort_mask_o   (abort_mask),
    .close_req_i    (close_req),
    .close_rsp_o    (close_rsp),
    .job_retry_o    (job_retry),
    .job_fault_o    (job_fault)
  );

endmodule
