// =============================================================================
// vz_cmd_jobs.sv : job table, admission order and job outcome
// =============================================================================

module vz_cmd_jobs
  import vz_pkg::*;
  import vz_cmd_pkg::*;
(
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic          [WordW-1:0]                    wdog_default_i,

  // descriptor fetch
  input  fetch_alloc_t                                 fetch_alloc_i,
  input  job_ev_t                                      refetch_i,
  input  fetch_done_t                                  fetch_done_i,
  input  job_ev_t                                      fetch_stuck_i,
  input  logic          [NumQueues-1:0]                clear_stop_i,
  output logic          [NumJobs-1:0]                  free_o,
  output logic          [NumJobs-1:0]                  refetch_pend_o,
  output logic          [NumJobs-1:0][QueueW-1:0]      ent_queue_o,
  output logic          [NumJobs-1:0][RingPtrW-1:0]    ent_ring_o,
  output logic          [NumQueues-1:0][JobCntW-1:0]   queue_jobs_o,
  output logic          [JobCntW-1:0]                  jobs_used_o,
  output logic          [JobCntW-1:0]                  jobs_quar_o,

  // admission and regions
  input  logic          [NumQueues-1:0]                queue_failed_i,
  output logic          [NumQueues-1:0]                cand_valid_o,
  output logic          [NumQueues-1:0][JobW-1:0]      cand_job_o,
  output logic          [NumQueues-1:0][PageCntW-1:0]  cand_pages_o,
  input  admit_t                                       admit_i,
  output logic          [NumJobs-1:0]                  region_free_o,
  input  logic          [NumJobs-1:0]                  region_owned_i,

  // dispatcher
  output logic          [NumJobs-1:0]                  run_o,
  output job_hdr_t      [NumJobs-1:0]                  hdr_o,
  output logic          [NumJobs-1:0][AttemptW-1:0]    attempt_o,
  output logic          [NumJobs-1:0][PageW-1:0]       region_base_o,
  output job_ev_t                                      start_clr_o,
  input  logic          [NumJobs-1:0]                  steps_done_i,

  // integrity unit
  input  logic          [NumExec-1:0][NumJobs-1:0]     unit_busy_i,
  input  logic          [NumJobs-1:0]                  abort_mask_i,
  output job_start_t                                   job_start_o,
  output close_req_t                                   close_req_o,
  input  close_rsp_t                                   close_rsp_i,
  input  retry_t                                       job_retry_i,
  input  job_fault_t                                   job_fault_i,

  // retirement
  output logic          [NumQueues-1:0]                head_done_o,
  output logic          [NumQueues-1:0][JobW-1:0]      head_job_o,
  output cpl_info_t     [NumJobs-1:0]                  cpl_info_o,
  // the status summary is for the register file
  /* verilator lint_off UNUSEDSIGNAL */
  input  retire_t                                      retire_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [3:0] MaxAttempts = 4'hF;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  job_state_e [NumJobs-1:0]                state_q;
  logic       [NumJobs-1:0][QueueW-1:0]    queue_q;
  logic       [NumJobs-1:0][RingPtrW-1:0]  ring_q;
  job_hdr_t   [NumJobs-1:0]                hdr_q;
  logic       [NumJobs-1:0][AttemptW-1:0]  attempt_q;
  logic       [NumJobs-1:0][AttemptW-1:0]  tries_q;
  logic       [NumJobs-1:0]                quar_q;
  logic       [NumJobs-1:0][PageW-1:0]     base_q;
  logic       [NumJobs-1:0]                start_pend_q;
  logic       [NumJobs-1:0]                refetch_pend_q;
  logic       [NumJobs-1:0]                passed_q;
  logic       [NumJobs-1:0][JobW-1:0]      next_q;
  cpl_info_t  [NumJobs-1:0]                out_q;

  // per queue order: list of entries in ring order, and the admission point
  logic [NumQueues-1:0][JobCntW-1:0]       lst_cnt_q;
  logic [NumQueues-1:0][JobW-1:0]          lst_head_q;
  logic [NumQueues-1:0][JobW-1:0]          lst_tail_q;
  logic [NumQueues-1:0][JobCntW-1:0]       adm_cnt_q;
  logic [NumQueues-1:0][JobW-1:0]          adm_q;
  logic [NumQueues-1:0][JobCntW-1:0]       qjobs_q;
  logic [JobCntW-1:0]                      used_q;

  // ===========================================================================
  // Admission point per queue
  // ===========================================================================

  logic [NumQueues-1:0] adm_advance;
  logic [NumQueues-1:0] adm_dep;
  logic [NumJobs-1:0]   dep_hit;
  logic [NumJobs-1:0]   pass_hit;

  for (genvar q = 0; q < NumQueues; q++) begin : g_adm
    logic [JobW-1:0] cand;
    logic            have;
    logic            skip;
    logic            ready;
    logic            admitted;

    assign cand     = adm_q[q];
    assign have     = (adm_cnt_q[q] != '0);
    // INVALID entries pass the admission point without a region
    assign skip     = have && (state_q[cand] == JobDone);
    // WAIT_PREV waits until every earlier job of the queue retired
    assign ready    = have && (state_q[cand] == JobAdmit) &&
                      (!hdr_q[cand].wait_prev || (cand == lst_head_q[q]));
    assign adm_dep[q]  = ready && hdr_q[cand].wait_prev && queue_failed_i[q];
    assign admitted    = admit_i.valid && (admit_i.job == cand) && have;

    assign cand_valid_o[q] = ready && !adm_dep[q];
    assign cand_job_o[q]   = cand;
    assign cand_pages_o[q] = hdr_q[cand].pages;
    assign adm_advance[q]  = skip || adm_dep[q] || admitted;
  end

  always_comb begin
    dep_hit  = '0;
    pass_hit = '0;
    for (int q = 0; q < NumQueues; q++) begin
      if (adm_dep[q]) dep_hit[adm_q[q]] = 1'b1;
      if (adm_advance[q]) pass_hit[adm_q[q]] = 1'b1;
    end
  end

  // ===========================================================================
  // Attempt start, close and release selection
  // ===========================================================================

  logic [NumJobs-1:0] busy_any;
  logic [NumJobs-1:0] close_cand;
  logic [NumJobs-1:0] release_cand;
  logic [NumJobs-1:0] running;
  logic               start_any;
  logic [JobW-1:0]    start_job;
  logic               close_any;
  logic [JobW-1:0]    close_job;
  logic               release_any;
  logic [JobW-1:0]    release_job;

  job_start_t job_start_q;
  close_req_t close_req_q;

  always_comb begin
    busy_any = '0;
    for (int u = 0; u < NumExec; u++) begin
      busy_any = busy_any | unit_busy_i[u];
    end
  end

  for (genvar j = 0; j < NumJobs; j++) begin : g_sel
    // the first cycle of an attempt still shows the previous attempt's steps
    assign running[j]      = (state_q[j] == JobRun) && !start_pend_q[j] &&
                             !(job_start_q.valid && (job_start_q.job == JobW'(j)));
    assign close_cand[j]   = running[j] && steps_done_i[j] && !unit_busy_i[ExecStore][j] &&
                             !abort_mask_i[j];
    assign release_cand[j] = (state_q[j] == JobRetired) && !busy_any[j] && !region_owned_i[j];
  end

  always_comb begin
    start_any   = 1'b0;
    start_job   = '0;
    close_any   = 1'b0;
    close_job   = '0;
    release_any = 1'b0;
    release_job = '0;
    for (int j = NumJobs - 1; j >= 0; j--) begin
      if (start_pend_q[j]) begin
        start_any = 1'b1;
        start_job = JobW'(j);
      end
      if (close_cand[j]) begin
        close_any = 1'b1;
        close_job = JobW'(j);
      end
      if (release_cand[j]) begin
        release_any = 1'b1;
        release_job = JobW'(j);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_start_q <= '0;
      close_req_q <= '0;
    end else begin
      job_start_q.valid <= 1'b0;
      close_req_q.valid <= 1'b0;
      if (start_any) begin
        job_start_q.valid       <= 1'b1;
        job_start_q.job         <= start_job;
        job_start_q.attempt     <= attempt_q[start_job];
        job_start_q.queue       <= queue_q[start_job];
        job_start_q.ring_index  <= ring_q[start_job];
        job_start_q.job_tag     <= hdr_q[start_job].job_tag;
        job_start_q.wdog_budget <= (hdr_q[start_job].wdog_budget != '0) ?
                                   hdr_q[start_job].wdog_budget : wdog_default_i;
      end
      if (close_any) begin
        close_req_q.valid   <= 1'b1;
        close_req_q.job     <= close_job;
        close_req_q.attempt <= attempt_q[close_job];
      end
    end
  end

  assign job_start_o       = job_start_q;
  assign close_req_o       = close_req_q;
  assign start_clr_o.valid = job_start_q.valid;
  assign start_clr_o.job   = job_start_q.job;

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  logic [NumJobs-1:0] free_region;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= {NumJobs{JobFree}};
      queue_q        <= '0;
      ring_q         <= '0;
      hdr_q          <= '0;
      attempt_q      <= '0;
      tries_q        <= '0;
      quar_q         <= '0;
      base_q         <= '0;
      start_pend_q   <= '0;
      refetch_pend_q <= '0;
      passed_q       <= '0;
      out_q          <= '0;
    end else begin
      for (int j = 0; j < NumJobs; j++) begin
        // taken by a new fetch
        if (fetch_alloc_i.valid && (fetch_alloc_i.job == JobW'(j))) begin
          state_q[j]        <= JobFetch;
          queue_q[j]        <= fetch_alloc_i.queue;
          ring_q[j]         <= fetch_alloc_i.ring;
          tries_q[j]        <= '0;
          start_pend_q[j]   <= 1'b0;
          refetch_pend_q[j] <= 1'b0;
          passed_q[j]       <= 1'b0;
          out_q[j]          <= '0;
        end

        // refetch after exhausted retries, restarted by CLEAR_STOP
        if (fetch_stuck_i.valid && (fetch_stuck_i.job == JobW'(j))) begin
          state_q[j] <= JobStuck;
        end
        if ((state_q[j] == JobStuck) && clear_stop_i[queue_q[j]]) begin
          refetch_pend_q[j] <= 1'b1;
        end
        if (refetch_i.valid && (refetch_i.job == JobW'(j))) begin
          state_q[j]        <= JobFetch;
          refetch_pend_q[j] <= 1'b0;
        end

        // fetched and validated
        if (fetch_done_i.valid && (fetch_done_i.job == JobW'(j))) begin
          hdr_q[j] <= fetch_done_i.hdr;
          if (fetch_done_i.rule != '0) begin
            state_q[j]      <= JobDone;
            out_q[j].status <= StatusInvalid;
            out_q[j].rule   <= fetch_done_i.rule;
          end else begin
            state_q[j] <= JobAdmit;
          end
        end

        // admission
        if (pass_hit[j]) begin
          passed_q[j] <= 1'b1;
        end
        if (dep_hit[j]) begin
          state_q[j]      <= JobDone;
          out_q[j].status <= StatusDependency;
        end
        // The attempt tag moves on from the previous owner's at admission,
        // so no late event or first-error filter of that owner matches.
        if (admit_i.valid && (admit_i.job == JobW'(j))) begin
          state_q[j]      <= JobRun;
          base_q[j]       <= admit_i.base;
          start_pend_q[j] <= 1'b1;
          attempt_q[j]    <= attempt_q[j] + 1'b1;
        end

        // attempt start and close
        if (start_any && (start_job == JobW'(j))) begin
          start_pend_q[j] <= 1'b0;
        end
        if (close_any && (close_job == JobW'(j))) begin
          state_q[j] <= JobClose;
        end
        if (close_rsp_i.valid && (close_rsp_i.job == JobW'(j)) && (state_q[j] == JobClose)) begin
          if (close_rsp_i.ok) begin
            state_q[j]      <= JobDone;
            out_q[j].status <= StatusOk;
          end else begin
            state_q[j] <= JobAbort;
          end
        end

        // retry or final fault from the integrity unit
        if (job_retry_i.valid && (job_retry_i.job == JobW'(j))) begin
          state_q[j]      <= JobRun;
          attempt_q[j]    <= attempt_q[j] + 1'b1;
          start_pend_q[j] <= 1'b1;
          if (tries_q[j] != MaxAttempts) begin
            tries_q[j] <= tries_q[j] + 1'b1;
          end
          out_q[j].cause  <= job_retry_i.cause;
          out_q[j].unit   <= job_retry_i.unit;
          out_q[j].step   <= job_retry_i.step;
          out_q[j].limb   <= job_retry_i.limb;
          out_q[j].detail <= job_retry_i.detail;
        end
        if (job_fault_i.valid && (job_fault_i.job == JobW'(j))) begin
          state_q[j]      <= JobDone;
          start_pend_q[j] <= 1'b0;
          out_q[j].status <= StatusFault;
          out_q[j].cause  <= job_fault_i.cause;
          out_q[j].unit   <= job_fault_i.unit;
          out_q[j].step   <= job_fault_i.step;
          out_q[j].limb   <= job_fault_i.limb;
          out_q[j].detail <= job_fault_i.detail;
          quar_q[j]       <= job_fault_i.quarantine;
        end

        // retirement and release
        if (retire_i.valid && (retire_i.job == JobW'(j))) begin
          state_q[j] <= JobRetired;
        end
        if (release_any && (release_job == JobW'(j))) begin
          state_q[j] <= JobFree;
          quar_q[j]  <= 1'b0;
        end
      end
    end
  end

  // regions are freed at completion, OK or FAULT
  always_comb begin
    free_region = '0;
    if (close_rsp_i.valid && close_rsp_i.ok && (state_q[close_rsp_i.job] == JobClose)) begin
      free_region[close_rsp_i.job] = 1'b1;
    end
    if (job_fault_i.valid) begin
      free_region[job_fault_i.job] = 1'b1;
    end
  end

  assign region_free_o = free_region;

  // ===========================================================================
  // Queue order lists
  // ===========================================================================

  logic [NumQueues-1:0] q_append;
  logic [NumQueues-1:0] q_pop;
  logic [NumQueues-1:0] q_release;

  for (genvar q = 0; q < NumQueues; q++) begin : g_list_ev
    assign q_append[q]  = fetch_alloc_i.valid && (fetch_alloc_i.queue == QueueW'(q));
    assign q_pop[q]     = retire_i.valid && (retire_i.queue == QueueW'(q));
    assign q_release[q] = release_any && (queue_q[release_job] == QueueW'(q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q     <= '0;
      lst_cnt_q  <= '0;
      lst_head_q <= '0;
      lst_tail_q <= '0;
      adm_cnt_q  <= '0;
      adm_q      <= '0;
      qjobs_q    <= '0;
      used_q     <= '0;
    end else begin
      // the tail of an empty list may already belong to another queue
      if (fetch_alloc_i.valid && (lst_cnt_q[fetch_alloc_i.queue] != '0)) begin
        next_q[lst_tail_q[fetch_alloc_i.queue]] <= fetch_alloc_i.job;
      end
      for (int q = 0; q < NumQueues; q++) begin
        // retirement order
        lst_cnt_q[q] <= lst_cnt_q[q] + JobCntW'(q_append[q]) - JobCntW'(q_pop[q]);
        if (q_append[q]) begin
          lst_tail_q[q] <= fetch_alloc_i.job;
        end
        if (q_append[q] && ((lst_cnt_q[q] == '0) ||
                            (q_pop[q] && (lst_cnt_q[q] == JobCntW'(1))))) begin
          lst_head_q[q] <= fetch_alloc_i.job;
        end else if (q_pop[q]) begin
          lst_head_q[q] <= next_q[lst_head_q[q]];
        end

        // admission order
        adm_cnt_q[q] <= adm_cnt_q[q] + JobCntW'(q_append[q]) - JobCntW'(adm_advance[q]);
        if (q_append[q] && ((adm_cnt_q[q] == '0) ||
                            (adm_advance[q] && (adm_cnt_q[q] == JobCntW'(1))))) begin
          adm_q[q] <= fetch_alloc_i.job;
        end else if (adm_advance[q]) begin
          adm_q[q] <= next_q[adm_q[q]];
        end

        // entries held, including retired ones still busy in a unit
        qjobs_q[q] <= qjobs_q[q] + JobCntW'(q_append[q]) - JobCntW'(q_release[q]);
      end
      used_q <= used_q + JobCntW'(fetch_alloc_i.valid) - JobCntW'(release_any);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  for (genvar j = 0; j < NumJobs; j++) begin : g_out
    logic no_attempt;
    assign no_attempt = (out_q[j].status == StatusInvalid) ||
                        (out_q[j].status == StatusDependency);

    assign free_o[j]         = (state_q[j] == JobFree);
    assign run_o[j]          = running[j];

    always_comb begin
      cpl_info_o[j]            = out_q[j];
      cpl_info_o[j].job_tag    = hdr_q[j].job_tag;
      cpl_info_o[j].ring_index = ring_q[j];
      cpl_info_o[j].queue      = queue_q[j];
      cpl_info_o[j].attempts   = no_attempt ? '0 :
                                 (tries_q[j] == MaxAttempts) ? MaxAttempts :
                                 tries_q[j] + 1'b1;
    end
  end

  for (genvar q = 0; q < NumQueues; q++) begin : g_head
    assign head_done_o[q] = (lst_cnt_q[q] != '0) && (state_q[lst_head_q[q]] == JobDone) &&
                            passed_q[lst_head_q[q]];
    assign head_job_o[q]  = lst_head_q[q];
  end

  assign refetch_pend_o = refetch_pend_q;
  assign ent_queue_o    = queue_q;
  assign ent_ring_o     = ring_q;
  assign queue_jobs_o   = qjobs_q;
  assign jobs_used_o    = used_q;
  assign jobs_quar_o    = JobCntW'($countones(quar_q));
  assign hdr_o          = hdr_q;
  assign attempt_o      = attempt_q;
  assign region_base_o  = base_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_alloc_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_alloc_i.valid |-> (state_q[fetch_alloc_i.job] == JobFree));

  a_done_fetching: assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_done_i.valid |-> (state_q[fetch_done_i.job] == JobFetch));

  a_admit_candidate: assert property (@(posedge clk_i) disable iff (!rst_ni)
    admit_i.valid |-> (state_q[admit_i.job] == JobAdmit) &&
                      cand_valid_o[queue_q[admit_i.job]] &&
                      (cand_job_o[queue_q[admit_i.job]] == admit_i.job));

  a_retry_state: assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_retry_i.valid |-> (state_q[job_retry_i.job] inside {JobRun, JobClose, JobAbort}));

  a_fault_state: assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_fault_i.valid |-> (state_q[job_fault_i.job] inside {JobRun, JobClose, JobAbort}));

  a_close_rsp: assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_req_o.valid |=> close_rsp_i.valid && (close_rsp_i.job == $past(close_req_o.job)));

  a_retire_head: assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_i.valid |-> head_done_o[retire_i.queue] &&
                       (head_job_o[retire_i.queue] == retire_i.job));

  a_list_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (used_q <= JobCntW'(NumJobs)) && (adm_cnt_q[0] <= lst_cnt_q[0]));

  // a quarantined entry is still held by the unit that owns its transactions
  a_out_no_x: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({job_start_o.valid, close_req_o.valid}));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
