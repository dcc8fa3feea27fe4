// =============================================================================
// fv_integrity.sv : one outcome per attempt, retry and mask rules
// =============================================================================

module fv_integrity
  import vz_pkg::*;
#(
  parameter int unsigned Cycles = 40000
) (
`ifdef FORMAL
  input logic                                    clk_i,
  input logic                                    rst_ni,
  input logic       [     JobW-1:0]              job_sel_i,
  input vz_regs_t                                regs_i,
  input ctr_clear_t                              ctr_clear_i,
  input logic                                    fault_pop_i,
  input err_event_t [NumErrSrc-1:0]              err_event_i,
  input logic       [NumEccSrc-1:0][        7:0] ecc_corr_i,
  input job_start_t                              job_start_i,
  input logic       [  NumJobs-1:0]              job_active_i,
  input logic       [  NumJobs-1:0]              job_progress_i,
  input logic       [  NumJobs-1:0]              xfer_refused_i,
  input logic       [  NumJobs-1:0]              turn_wait_i,
  input logic       [  NumExec-1:0][NumJobs-1:0] unit_busy_i,
  input close_req_t                              close_req_i
`endif
);

  // ===========================================================================
  // Simulation inputs
  // ===========================================================================

`ifndef FORMAL
  localparam int unsigned SimJobs = 4;

  logic                                     clk_i;
  logic                                     rst_ni;
  logic       [     JobW-1:0]               job_sel_i;
  vz_regs_t                                 regs_i;
  ctr_clear_t                               ctr_clear_i;
  logic                                     fault_pop_i;
  err_event_t [NumErrSrc-1:0]               err_event_i;
  logic       [NumEccSrc-1:0][         7:0] ecc_corr_i;
  job_start_t                               job_start_i;
  logic       [  NumJobs-1:0]               job_active_i;
  logic       [  NumJobs-1:0]               job_progress_i;
  logic       [  NumJobs-1:0]               xfer_refused_i;
  logic       [  NumJobs-1:0]               turn_wait_i;
  logic       [  NumExec-1:0][ NumJobs-1:0] unit_busy_i;
  close_req_t                               close_req_i;
  int                                       cycle;
  int                                       seen           [4];
  int                                       pick;

  // command processor state of the entries the driver uses
  logic       [  SimJobs-1:0]               sim_use;
  logic       [  SimJobs-1:0]               sim_retry;
  logic       [  SimJobs-1:0]               sim_live;
  logic       [  SimJobs-1:0]               sim_closed;
  logic       [  SimJobs-1:0]               sim_quar;
  logic       [  SimJobs-1:0][AttemptW-1:0] sim_att;
  logic       [  SimJobs-1:0]               sim_mask;
  logic       [  SimJobs-1:0]               sim_busy;
`endif

  // ===========================================================================
  // Unit
  // ===========================================================================

  integ_status_t               status;
  logic          [NumJobs-1:0] mask;
  close_rsp_t                  close_rsp;
  retry_t                      retry;
  job_fault_t                  fault;

  vz_integrity u_integ (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .regs_i        (regs_i),
    .ctr_clear_i   (ctr_clear_i),
    .fault_pop_i   (fault_pop_i),
    .status_o      (status),
    .err_event_i   (err_event_i),
    .ecc_corr_i    (ecc_corr_i),
    .job_start_i   (job_start_i),
    .job_active_i  (job_active_i),
    .job_progress_i(job_progress_i),
    .xfer_refused_i(xfer_refused_i),
    .turn_wait_i   (turn_wait_i),
    .unit_busy_i   (unit_busy_i),
    .abort_mask_o  (mask),
    .close_req_i   (close_req_i),
    .close_rsp_o   (close_rsp),
    .job_retry_o   (retry),
    .job_fault_o   (fault)
  );

  // ===========================================================================
  // Tracked entry
  // ===========================================================================

  logic [NumJobs-1:0] busy_any;
  logic               start_j;
  logic               close_j;
  logic               rsp_ok_j;
  logic               retry_j;
  logic               fault_j;
  logic               err_j;
  logic [        1:0] outcomes;
  logic               mask_j;
  logic               busy_j;

  always_comb begin
    busy_any = '0;
    for (int u = 0; u < NumExec; u++) begin
      busy_any |= unit_busy_i[u];
    end
  end

  assign start_j  = job_start_i.valid && (job_start_i.job == job_sel_i);
  assign close_j  = close_req_i.valid && (close_req_i.job == job_sel_i);
  assign rsp_ok_j = close_rsp.valid && close_rsp.ok && (close_rsp.job == job_sel_i);
  assign retry_j  = retry.valid && (retry.job == job_sel_i);
  assign fault_j  = fault.valid && (fault.job == job_sel_i);
  assign outcomes = 2'(rsp_ok_j) + 2'(retry_j) + 2'(fault_j);
  assign mask_j   = mask[job_sel_i];
  assign busy_j   = busy_any[job_sel_i];

  // An entry is in use from its start until it retires OK or FAULT, and a
  // quarantined one until no unit is busy with it. An attempt is live from
  // its start until its outcome, and its errors are events that name it.
  logic                in_use_q;
  logic                retry_pend_q;
  logic                quar_q;
  logic                live_q;
  logic                closed_q;
  logic                err_q;
  logic                aborted_q;
  logic                req_bad_q;
  logic                req_q;
  logic [    JobW-1:0] req_job_q;
  logic                busy_q;
  logic                mask_prev_q;
  logic [AttemptW-1:0] att_q;
  logic                done_q;
  logic                quar_end;

  always_comb begin
    err_j = 1'b0;
    for (int s = 0; s < NumErrSrc; s++) begin
      err_j |= err_event_i[s].valid && err_event_i[s].has_job &&
               (err_event_i[s].job == job_sel_i) && (err_event_i[s].attempt == att_q) && live_q;
    end
  end

  // A quarantined entry is released one cycle after the cycle in which no
  // unit is busy with it, as the command processor registers its release.
  assign quar_end = quar_q && !busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q     <= 1'b0;
      retry_pend_q <= 1'b0;
      quar_q       <= 1'b0;
      live_q       <= 1'b0;
      closed_q     <= 1'b0;
      err_q        <= 1'b0;
      aborted_q    <= 1'b0;
      req_bad_q    <= 1'b0;
      req_q        <= 1'b0;
      req_job_q    <= '0;
      busy_q       <= 1'b0;
      mask_prev_q  <= 1'b0;
      att_q        <= '0;
      done_q       <= 1'b0;
    end else begin
      req_q       <= close_req_i.valid;
      req_job_q   <= close_req_i.job;
      busy_q      <= busy_any[job_sel_i];
      mask_prev_q <= mask[job_sel_i];
      req_bad_q   <= err_q || err_j || mask[job_sel_i];
      if (start_j) begin
        in_use_q     <= 1'b1;
        retry_pend_q <= 1'b0;
        live_q       <= 1'b1;
        closed_q     <= 1'b0;
        err_q        <= 1'b0;
        aborted_q    <= 1'b0;
        done_q       <= 1'b0;
        att_q        <= job_start_i.attempt;
      end else begin
        if (err_j) begin
          err_q <= 1'b1;
        end
        if (mask[job_sel_i]) begin
          aborted_q <= 1'b1;
        end
        if (close_j) begin
          closed_q <= 1'b1;
        end
        if (outcomes != '0) begin
          live_q <= 1'b0;
          done_q <= 1'b1;
        end
        if (rsp_ok_j || (fault_j && !fault.quarantine) || quar_end) begin
          in_use_q <= 1'b0;
        end
        if (retry_j) begin
          retry_pend_q <= 1'b1;
        end
      end
      if (fault_j && fault.quarantine) begin
        quar_q <= 1'b1;
      end
      if (quar_end) begin
        quar_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Simulation stimulus
  // ===========================================================================

`ifndef FORMAL
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  // entry outcomes as the command processor sees them
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sim_use    <= '0;
      sim_retry  <= '0;
      sim_live   <= '0;
      sim_closed <= '0;
      sim_quar   <= '0;
      sim_att    <= '0;
      sim_mask   <= '0;
      sim_busy   <= '0;
    end else begin
      sim_mask <= mask[SimJobs-1:0];
      sim_busy <= busy_any[SimJobs-1:0];
      for (int e = 0; e < SimJobs; e++) begin
        if (job_start_i.valid && (job_start_i.job == JobW'(e))) begin
          sim_use[e]    <= 1'b1;
          sim_retry[e]  <= 1'b0;
          sim_live[e]   <= 1'b1;
          sim_closed[e] <= 1'b0;
          sim_att[e]    <= job_start_i.attempt;
        end
        if (close_rsp.valid && (close_rsp.job == JobW'(e)) && close_rsp.ok) begin
          sim_use[e]  <= 1'b0;
          sim_live[e] <= 1'b0;
        end
        if (retry.valid && (retry.job == JobW'(e))) begin
          sim_retry[e] <= 1'b1;
          sim_live[e]  <= 1'b0;
        end
        if (fault.valid && (fault.job == JobW'(e))) begin
          sim_live[e] <= 1'b0;
          if (fault.quarantine) begin
            sim_quar[e] <= 1'b1;
          end else begin
            sim_use[e] <= 1'b0;
          end
        end
        if (sim_quar[e] && !sim_busy[e]) begin
          sim_quar[e] <= 1'b0;
          sim_use[e]  <= 1'b0;
        end
        if (close_req_i.valid && (close_req_i.job == JobW'(e))) begin
          sim_closed[e] <= 1'b1;
        end
      end
    end
  end

  // Four entries start, run, close and take errors of the current and of
  // stale attempts. Units hold entries busy in long stretches.
  initial begin
    rst_ni         = 1'b0;
    job_sel_i      = JobW'(1);
    regs_i         = '0;
    ctr_clear_i    = '0;
    fault_pop_i    = 1'b0;
    err_event_i    = '0;
    ecc_corr_i     = '0;
    job_start_i    = '0;
    job_active_i   = '0;
    job_progress_i = '0;
    xfer_refused_i = '0;
    turn_wait_i    = '0;
    unit_busy_i    = '0;
    close_req_i    = '0;
    seen           = '{default: 0};
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      rst_ni = (cycle >= 2) && ($urandom_range(9999) != 0);
      if (cycle % 5000 == 0) begin
        regs_i.retry_limit   = 4'($urandom_range(3));
        regs_i.wdog_default  = 32'($urandom_range(60, 20));
        regs_i.drain_timeout = 32'($urandom_range(40, 1));
      end
      ctr_clear_i = ($urandom_range(199) == 0) ? ctr_clear_t'($urandom) : '0;
      fault_pop_i = ($urandom_range(3) == 0);
      for (int c = 0; c < NumEccSrc; c++) begin
        ecc_corr_i[c] = ($urandom_range(9) == 0) ? 8'($urandom) : '0;
      end

      job_start_i = '0;
      pick = $urandom_range(SimJobs - 1);
      if ((!sim_use[pick] || sim_retry[pick]) && ($urandom_range(99) < 20)) begin
        job_start_i.valid       = 1'b1;
        job_start_i.job         = JobW'(pick);
        job_start_i.attempt     = sim_att[pick] + 1'b1;
        job_start_i.queue       = QueueW'($urandom);
        job_start_i.ring_index  = RingPtrW'($urandom);
        job_start_i.job_tag     = $urandom;
        job_start_i.wdog_budget = ($urandom_range(1) == 0) ? '0 : 32'($urandom_range(80, 10));
      end

      close_req_i = '0;
      pick = $urandom_range(SimJobs - 1);
      if (sim_live[pick] && !sim_closed[pick] &&
          !(job_start_i.valid && (job_start_i.job == JobW'(pick))) &&
          ($urandom_range(
          99
        ) < 8)) begin
        close_req_i.valid   = 1'b1;
        close_req_i.job     = JobW'(pick);
        close_req_i.attempt = sim_att[pick];
      end

      for (int s = 0; s < NumErrSrc; s++) begin
        err_event_i[s] = '0;
        if ($urandom_range(99) < 2) begin
          pick                   = $urandom_range(SimJobs - 1);
          err_event_i[s].valid   = 1'b1;
          err_event_i[s].has_job = !ErrNoJobSrc[s] || ($urandom_range(9) != 0);
          err_event_i[s].job     = JobW'(pick);
          err_event_i[s].attempt = ($urandom_range(3) == 0) ? AttemptW'($urandom) : sim_att[pick];
          err_event_i[s].queue   = QueueW'($urandom);
          err_event_i[s].cause   = 8'($urandom_range(22, 1));
          err_event_i[s].step    = StepW'($urandom);
          err_event_i[s].limb    = LimbW'($urandom);
          err_event_i[s].detail  = {$urandom, $urandom};
        end
      end

      for (int e = 0; e < SimJobs; e++) begin
        job_active_i[e]   = sim_live[e] && ($urandom_range(99) < 80);
        job_progress_i[e] = job_active_i[e] && ($urandom_range(99) < 5);
        xfer_refused_i[e] = job_active_i[e] && ($urandom_range(99) < 20);
        turn_wait_i[e]    = job_active_i[e] && ($urandom_range(99) < 10);
        for (int u = 0; u < NumExec; u++) begin
          if ($urandom_range(99) < 10) begin
`ifdef FV_UNITS_STRICT
            unit_busy_i[u][e] = sim_use[e] && ($urandom_range(99) < 30) &&
              (!mask[e] || busy_any[e]);
`else
            unit_busy_i[u][e] = sim_use[e] && ($urandom_range(99) < 30) &&
              (!sim_mask[e] || !mask[e] || busy_any[e]);
`endif
          end
        end
      end
    end
    if (seen[0] == 0 || seen[1] == 0 || seen[2] == 0 || seen[3] == 0) begin
      $fatal(1, "fv_integrity: an outcome kind was never seen for the tracked entry");
    end
    $display(
      "fv_integrity: %0d cycles, entry %0d had %0d ok, %0d retries, %0d faults, %0d quarantines",
      Cycles, job_sel_i, seen[0], seen[1], seen[2], seen[3]);
    $finish;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (rsp_ok_j) begin
        seen[0] <= seen[0] + 1;
      end
      if (retry_j) begin
        seen[1] <= seen[1] + 1;
      end
      if (fault_j) begin
        seen[fault.quarantine?3 : 2] <= seen[fault.quarantine?3 : 2] + 1;
      end
    end
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  // verilog_format: off
`ifdef FORMAL
  // every trace starts in reset
  logic                start_q = 1'b1;
  logic     [JobW-1:0] job_q;
  vz_regs_t            regs_q;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
    job_q   <= job_sel_i;
    regs_q  <= regs_i;
  end

  always_comb begin
    if (start_q) begin
      f_start_reset: assume (!rst_ni);
    end
  end

  // Command processor, for the tracked entry: an attempt starts on a free
  // entry or after a retry, with the next attempt number, and is closed at
  // most once while it is live. Registers are static.
  f_job_fixed: assume property (@(posedge clk_i) start_q || (job_sel_i == job_q));
  f_regs_fixed: assume property (@(posedge clk_i) start_q || (regs_i == regs_q));
  f_start_free: assume property (@(posedge clk_i)
    !rst_ni || !start_j || ((!in_use_q || retry_pend_q) && (job_start_i.attempt == att_q + 1'b1)));
  f_close_live: assume property (@(posedge clk_i)
    !rst_ni || !close_j || (live_q && !closed_q && !start_j && (close_req_i.attempt == att_q)));

  // units: only the command processor and the scratchpad raise errors without a job
  for (genvar s = 0; s < NumErrSrc; s++) begin : g_no_job_src
    f_no_job_src: assume property (@(posedge clk_i)
      !rst_ni || !err_event_i[s].valid || err_event_i[s].has_job || ErrNoJobSrc[s]);
  end

  // Units: work taken before the mask was seen may still raise busy in the
  // cycle the mask rises, but a unit never takes new work of a masked entry.
`ifdef FV_UNITS_STRICT
  // units that never raise busy while the mask is high, even in its first cycle
  f_quiesce: assume property (@(posedge clk_i)
    !rst_ni || !(mask[job_sel_i] && busy_any[job_sel_i] && !busy_q));
`else
  f_quiesce: assume property (@(posedge clk_i)
    !rst_ni || !(mask_prev_q && mask[job_sel_i] && busy_any[job_sel_i] && !busy_q));
`endif

  // outcome, close, sequencer and mask rules
  f_one_outcome: assert property (@(posedge clk_i)
    !rst_ni || (outcomes == '0) || ((outcomes == 2'd1) && !done_q));
  f_ok_clean: assert property (@(posedge clk_i)
    !rst_ni || !rsp_ok_j || (!req_bad_q && !mask[job_sel_i]));
  f_abort_outcome: assert property (@(posedge clk_i) !rst_ni || !(retry_j || fault_j) || aborted_q);
  f_rsp_timing: assert property (@(posedge clk_i)
    !rst_ni || ((close_rsp.valid == req_q) && (!req_q || (close_rsp.job == req_job_q))));
  f_retry_idle: assert property (@(posedge clk_i)
    !rst_ni || !retry_j || (!busy_any[job_sel_i] && !busy_q));
  f_fault_idle: assert property (@(posedge clk_i)
    !rst_ni || !fault_j || fault.quarantine || (!busy_any[job_sel_i] && !busy_q));
  f_one_pulse: assert property (@(posedge clk_i) !rst_ni || !(retry.valid && fault.valid));
  f_mask_in_use: assert property (@(posedge clk_i) !rst_ni || !mask[job_sel_i] || in_use_q);

  c_ok: cover property (@(posedge clk_i) rst_ni && rsp_ok_j && !start_q);
  c_retry_ok: cover property (@(posedge clk_i) rst_ni && rsp_ok_j && (att_q == 4'd2));
  c_fault: cover property (@(posedge clk_i) rst_ni && fault_j && !fault.quarantine);
  c_quarantine: cover property (@(posedge clk_i) rst_ni && quar_end && !fault_j);
  c_close_race: cover property (@(posedge clk_i)
    rst_ni && close_rsp.valid && !close_rsp.ok && (close_rsp.job == job_sel_i) && !req_bad_q);
`else
  a_start_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_j |-> (!in_use_q || retry_pend_q) && job_start_i.attempt == att_q + 1'b1);

  a_one_outcome: assert property (@(posedge clk_i) disable iff (!rst_ni)
    outcomes != '0 |-> outcomes == 2'd1 && !done_q);

  a_ok_clean: assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_j ##1 rsp_ok_j |-> !$past(err_q || err_j || mask_j) && !mask_j);

  a_abort_outcome: assert property (@(posedge clk_i) disable iff (!rst_ni)
    retry_j || fault_j |-> aborted_q);

  a_rsp_timing: assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_req_i.valid |=> close_rsp.valid && close_rsp.job == $past(close_req_i.job));

  a_quiesce: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(mask_j) && mask_j && !$past(busy_j) |->
      !busy_j);

  a_retry_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    retry_j |-> !busy_j && !$past(busy_j));

  a_fault_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_j && !fault.quarantine |-> !busy_j && !$past(busy_j));

  a_one_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(retry.valid && fault.valid));

  a_mask_in_use: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mask_j |-> in_use_q);
`endif
  // verilog_format: on

endmodule
