// =============================================================================
// vz_cmd.sv : command processor, registers, rings, jobs and dispatch
// =============================================================================

module vz_cmd
  import vz_pkg::*;
  import vz_cmd_pkg::*;
#(
  parameter vz_cfg_t            Cfg         = VzDefaultCfg,
  parameter logic [NumExec-1:0] UnitPresent = '1,
  parameter type                apb_req_t   = vz_pkg::apb_req_t,
  parameter type                apb_rsp_t   = vz_pkg::apb_rsp_t
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // host side
  input  apb_req_t                          apb_req_i,
  output apb_rsp_t                          apb_rsp_o,
  output logic                              irq_o,
  output vz_regs_t                          regs_o,
  output ctr_clear_t                        ctr_clear_o,
  output logic                              fault_pop_o,
  input  integ_status_t                     integ_status_i,

  // descriptor fetch through the load engine
  output desc_req_t                         desc_req_o,
  input  logic                              desc_req_ready_i,
  input  desc_beat_t                        desc_beat_i,

  // completion writes through the store engine
  output cpl_req_t                          cpl_req_o,
  input  logic                              cpl_req_ready_i,
  input  cpl_rsp_t                          cpl_rsp_i,

  // step dispatch and progress
  output step_cmd_t                         step_cmd_o,
  output logic        [NumExec-1:0]         step_valid_o,
  input  logic        [NumExec-1:0]         step_ready_i,
  input  logic        [NumJobs-1:0]         store_room_i,
  input  unit_prog_t  [NumExec-1:0]         unit_prog_i,
  input  prog_query_t [NumExec-1:0]         prog_query_i,
  output logic        [NumExec-1:0][LimbW-1:0] prog_count_o,

  // modulus table and seed writes
  input  mod_rd_req_t [NumExec-1:0]         mod_rd_req_i,
  output mod_rd_rsp_t [NumExec-1:0]         mod_rd_rsp_o,
  output seed_wr_t                          seed_wr_o,
  input  seed_ded_t                         seed_ded_i,

  // job state
  input  logic                              spad_clear_done_i,
  input  logic        [NumExec-1:0][NumJobs-1:0] unit_busy_i,
  input  logic        [NumJobs-1:0]         abort_mask_i,
  output job_start_t                        job_start_o,
  output close_req_t                        close_req_o,
  input  close_rsp_t                        close_rsp_i,
  input  retry_t                            job_retry_i,
  input  job_fault_t                        job_fault_i,
  output logic        [NumJobs-1:0]         job_active_o,
  output logic        [NumJobs-1:0]         job_progress_o,
  output err_event_t                        desc_err_o,
  output err_event_t                        cpl_err_o,
  output logic        [7:0]                 ecc_corr_o
);


  // ===========================================================================
  // Internal signals
  // ===========================================================================

  // registers
  queue_regs_t [NumQueues-1:0]              queue_regs;
  logic        [NumQueues-1:0]              clear_stop;
  logic        [NumQueues-1:0]              queue_failed;
  logic        [ModIdxW-1:0]                mod_sel;
  mod_entry_t                               mod_rdata;
  mod_wr_t                                  mod_wr;
  logic        [NumModuli-1:0][NumLogN-1:0] logn_ok;

  // fetch
  fetch_alloc_t                             fetch_alloc;
  job_ev_t                                  refetch;
  fetch_done_t                              fetch_done;
  job_ev_t                                  fetch_stuck;
  step_info_wr_t                            info_wr;
  queue_stop_t                              desc_stop;

  // job table
  logic        [NumJobs-1:0]                free;
  logic        [NumJobs-1:0]                refetch_pend;
  logic        [NumJobs-1:0][QueueW-1:0]    ent_queue;
  logic        [NumJobs-1:0][RingPtrW-1:0]  ent_ring;
  logic        [NumQueues-1:0][JobCntW-1:0] queue_jobs;
  logic        [JobCntW-1:0]                jobs_used;
  logic        [JobCntW-1:0]                jobs_quar;
  logic        [NumQueues-1:0]              cand_valid;
  logic        [NumQueues-1:0][JobW-1:0]    cand_job;
  logic        [NumQueues-1:0][PageCntW-1:0] cand_pages;
  admit_t                                   admit;
  logic        [NumJobs-1:0]                region_free;
  logic        [NumJobs-1:0]                region_owned;
  logic        [NumJobs-1:0]                run;
  job_hdr_t    [NumJobs-1:0]                hdr;
  logic        [NumJobs-1:0][AttemptW-1:0]  attempt;
  logic        [NumJobs-1:0][PageW-1:0]     region_base;
  job_ev_t                                  start_clr;
  logic        [NumJobs-1:0]                steps_done;

  // retirement
  logic        [NumQueues-1:0]              head_done;
  logic        [NumQueues-1:0][JobW-1:0]    head_job;
  cpl_info_t   [NumJobs-1:0]                cpl_info;
  retire_t                                  retire;
  queue_stop_t                              cpl_stop;

  // step buffer
  logic                                     sb_wr_en;
  logic        [SbAddrW-1:0]                sb_wr_addr;
  logic        [AxiDataW-1:0]               sb_wr_data;
  logic                                     sb_rd_en;
  logic        [SbAddrW-1:0]                sb_rd_addr;
  logic        [AxiDataW-1:0]               sb_rd_data;

  // ===========================================================================
  // Register file
  // ===========================================================================

  vz_cmd_regs #(
    .apb_req_t (apb_req_t),
    .apb_rsp_t (apb_rsp_t)
  ) u_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .apb_req_i         (apb_req_i),
    .apb_rsp_o         (apb_rsp_o),
    .irq_o             (irq_o),
    .regs_o            (regs_o),
    .ctr_clear_o       (ctr_clear_o),
    .fault_pop_o       (fault_pop_o),
    .integ_status_i    (integ_status_i),
    .seed_wr_o         (seed_wr_o),
    .mod_sel_o         (mod_sel),
    .mod_rdata_i       (mod_rdata),
    .mod_wr_o          (mod_wr),
    .queue_o           (queue_regs),
    .clear_stop_o      (clear_stop),
    .queue_failed_o    (queue_failed),
    .spad_clear_done_i (spad_clear_done_i),
    .jobs_used_i       (jobs_used),
    .jobs_quar_i       (jobs_quar),
    .queue_jobs_i      (queue_jobs),
    .fetch_alloc_i     (fetch_alloc),
    .retire_i          (retire),
    .desc_stop_i       (desc_stop),
    .cpl_stop_i        (cpl_stop)
  );

  // ===========================================================================
  // Modulus table
  // ===========================================================================

  vz_cmd_modtab #(
    .NumPorts(NumExec)
  ) u_modtab (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rd_req_i    (mod_rd_req_i),
    .rd_rsp_o    (mod_rd_rsp_o),
    .seed_ded_i  (seed_ded_i),
    .apb_sel_i   (mod_sel),
    .apb_rdata_o (mod_rdata),
    .wr_i        (mod_wr),
    .logn_ok_o   (logn_ok),
    .ecc_corr_o  (ecc_corr_o)
  );

  // ===========================================================================
  // Descriptor fetch and validation
  // ===========================================================================

  vz_cmd_fetch #(
    .Cfg         (Cfg),
    .UnitPresent (UnitPresent)
  ) u_fetch (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .queue_i           (queue_regs),
    .retry_limit_i     (regs_o.retry_limit),
    .spad_clear_done_i (spad_clear_done_i),
    .free_i            (free),
    .refetch_pend_i    (refetch_pend),
    .ent_queue_i       (ent_queue),
    .ent_ring_i        (ent_ring),
    .queue_jobs_i      (queue_jobs),
    .jobs_used_i       (jobs_used),
    .alloc_o           (fetch_alloc),
    .refetch_o         (refetch),
    .done_o            (fetch_done),
    .stuck_o           (fetch_stuck),
    .info_wr_o         (info_wr),
    .stop_o            (desc_stop),
    .err_o             (desc_err_o),
    .desc_req_o        (desc_req_o),
    .desc_req_ready_i  (desc_req_ready_i),
    .desc_beat_i       (desc_beat_i),
    .sb_wr_en_o        (sb_wr_en),
    .sb_wr_addr_o      (sb_wr_addr),
    .sb_wr_data_o      (sb_wr_data),
    .logn_ok_i         (logn_ok)
  );

  // ===========================================================================
  // Step buffer
  // ===========================================================================

  vz_ram_1r1w #(
    .Depth (SbDepth),
    .Width (AxiDataW)
  ) u_step_buf (
    .clk_i     (clk_i),
    .wr_en_i   (sb_wr_en),
    .wr_addr_i (sb_wr_addr),
    .wr_data_i (sb_wr_data),
    .rd_en_i   (sb_rd_en),
    .rd_addr_i (sb_rd_addr),
    .rd_data_o (sb_rd_data)
  );

  // ===========================================================================
  // Job table
  // ===========================================================================

  vz_cmd_jobs u_jobs (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .wdog_default_i (regs_o.wdog_default),
    .fetch_alloc_i  (fetch_alloc),
    .refetch_i      (refetch),
    .fetch_done_i   (fetch_done),
    .fetch_stuck_i  (fetch_stuck),
    .clear_stop_i   (clear_stop),
    .free_o         (free),
    .refetch_pend_o (refetch_pend),
    .ent_queue_o    (ent_queue),
    .ent_ring_o     (ent_ring),
    .queue_jobs_o   (queue_jobs),
    .jobs_used_o    (jobs_used),
    .jobs_quar_o    (jobs_quar),
    .queue_failed_i (queue_failed),
    .cand_valid_o   (cand_valid),
    .cand_job_o     (cand_job),
    .cand_pages_o   (cand_pages),
    .admit_i        (admit),
    .region_free_o  (region_free),
    .region_owned_i (region_owned),
    .run_o          (run),
    .hdr_o          (hdr),
    .attempt_o      (attempt),
    .region_base_o  (region_base),
    .start_clr_o    (start_clr),
    .steps_done_i   (steps_done),
    .unit_busy_i    (unit_busy_i),
    .abort_mask_i   (abort_mask_i),
    .job_start_o    (job_start_o),
    .close_req_o    (close_req_o),
    .close_rsp_i    (close_rsp_i),
    .job_retry_i    (job_retry_i),
    .job_fault_i    (job_fault_i),
    .head_done_o    (head_done),
    .head_job_o     (head_job),
    .cpl_info_o     (cpl_info),
    .retire_i       (retire)
  );

  // ===========================================================================
  // Region allocator
  // ===========================================================================

  vz_cmd_alloc #(
    .Cfg(Cfg)
  ) u_alloc (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .starve_limit_i (regs_o.starve_limit),
    .cand_valid_i   (cand_valid),
    .cand_job_i     (cand_job),
    .cand_pages_i   (cand_pages),
    .admit_o        (admit),
    .free_i         (region_free),
    .owned_o        (region_owned)
  );

  // ===========================================================================
  // Dispatcher
  // ===========================================================================

  vz_cmd_disp #(
    .UnitPresent(UnitPresent)
  ) u_disp (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .info_wr_i      (info_wr),
    .run_i          (run),
    .hdr_i          (hdr),
    .attempt_i      (attempt),
    .queue_i        (ent_queue),
    .region_base_i  (region_base),
    .start_clr_i    (start_clr),
    .abort_mask_i   (abort_mask_i),
    .steps_done_o   (steps_done),
    .sb_rd_en_o     (sb_rd_en),
    .sb_rd_addr_o   (sb_rd_addr),
    .sb_rd_data_i   (sb_rd_data),
    .step_cmd_o     (step_cmd_o),
    .step_valid_o   (step_valid_o),
    .step_ready_i   (step_ready_i),
    .store_room_i   (store_room_i),
    .unit_prog_i    (unit_prog_i),
    .prog_query_i   (prog_query_i),
    .prog_count_o   (prog_count_o),
    .store_busy_i   (unit_busy_i[ExecStore]),
    .job_active_o   (job_active_o),
    .job_progress_o (job_progress_o)
  );

  // ===========================================================================
  // Retirement
  // ===========================================================================

  vz_cmd_retire u_retire (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .queue_i         (queue_regs),
    .retry_limit_i   (regs_o.retry_limit),
    .clear_stop_i    (clear_stop),
    .head_done_i     (head_done),
    .head_job_i      (head_job),
    .cpl_info_i      (cpl_info),
    .retire_o        (retire),
    .cpl_req_o       (cpl_req_o),
    .cpl_req_ready_i (cpl_req_ready_i),
    .cpl_rsp_i       (cpl_rsp_i),
    .stop_o          (cpl_stop),
    .err_o           (cpl_err_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_desc_err_no_job: assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_err_o.valid |-> !desc_err_o.has_job);

  a_cpl_err_no_job: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_err_o.valid |-> !cpl_err_o.has_job);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
