// =============================================================================
// vz_integrity.sv : error events, abort, retry, watchdogs and fault records
// =============================================================================

module vz_integrity
  import vz_pkg::*;
#(
  parameter vz_cfg_t Cfg = VzDefaultCfg
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  // starve and scrub settings belong to other units
  /* verilator lint_off UNUSEDSIGNAL */
  input  vz_regs_t      regs_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  ctr_clear_t    ctr_clear_i,
  input  logic          fault_pop_i,
  output integ_status_t status_o,

  input err_event_t [NumErrSrc-1:0]      err_event_i,
  input logic       [NumEccSrc-1:0][7:0] ecc_corr_i,

  input  job_start_t                            job_start_i,
  input  logic       [NumJobs-1:0]              job_active_i,
  input  logic       [NumJobs-1:0]              job_progress_i,
  input  logic       [NumJobs-1:0]              xfer_refused_i,
  input  logic       [NumJobs-1:0]              turn_wait_i,
  input  logic       [NumExec-1:0][NumJobs-1:0] unit_busy_i,
  output logic       [NumJobs-1:0]              abort_mask_o,

  input  close_req_t close_req_i,
  output close_rsp_t close_rsp_o,
  output retry_t     job_retry_o,
  output job_fault_t job_fault_o
);

  localparam int unsigned TimerW = 32;
  localparam int unsigned EccSumW = $clog2(NumEccSrc * 255 + 1);
  localparam int unsigned DedCntW = $clog2(NumErrSrc + 1);
  localparam int unsigned JobCntW = $clog2(NumJobs + 1);
  localparam int unsigned LogDepth = 32;

  typedef enum logic [2:0] {
    EntIdle       = 3'd0,
    EntRun        = 3'd1,
    EntAbort      = 3'd2,
    EntRetry      = 3'd3,
    EntRetire     = 3'd4,
    EntQuarantine = 3'd5
  } ent_state_e;

  // first uncorrected error of an attempt
  typedef struct packed {
    logic [7:0]       cause;
    logic [3:0]       unit;
    logic [StepW-1:0] step;
    logic [LimbW-1:0] limb;
    logic [63:0]      detail;
  } err_rec_t;

  // the watchdog reports the budget that ran out
  function automatic err_rec_t watchdog_rec(input logic [TimerW-1:0] budget);
    return '{
      cause: 8'(CauseWatchdog),
      unit: 4'(UnitInteg),
      step: '0,
      limb: '0,
      detail: 64'(budget)
    };
  endfunction

  function automatic logic ded_cause(input logic [7:0] cause);
    return (cause == 8'(CauseSpadDed)) || (cause == 8'(CauseSeedDed)) ||
           (cause == 8'(CauseModDed)) || (cause == 8'(CauseScrubDed)) ||
           (cause == 8'(CauseConstDed));
  endfunction

  // ===========================================================================
  // Entry table
  // ===========================================================================

  ent_state_e [NumJobs-1:0]               state_q;
  logic       [NumJobs-1:0]               mask_q;
  logic       [NumJobs-1:0][AttemptW-1:0] attempt_q;
  logic       [NumJobs-1:0][AttemptW-1:0] retries_q;
  logic       [NumJobs-1:0][  TimerW-1:0] budget_q;
  logic       [NumJobs-1:0]               wdog_en_q;
  logic       [NumJobs-1:0][  TimerW-1:0] timer_q;
  logic       [NumJobs-1:0][  QueueW-1:0] queue_q;
  logic       [NumJobs-1:0][RingPtrW-1:0] ring_q;
  logic       [NumJobs-1:0][   WordW-1:0] tag_q;
  err_rec_t   [NumJobs-1:0]               rec_q;

  logic       [NumJobs-1:0]               run;
  logic       [NumJobs-1:0]               busy_any;
  logic       [NumJobs-1:0]               busy_q;

  always_comb begin
    busy_any = '0;
    for (int u = 0; u < NumExec; u++) begin
      busy_any = busy_any | unit_busy_i[u];
    end
  end

  for (genvar j = 0; j < NumJobs; j++) begin : g_run
    assign run[j] = (state_q[j] == EntRun);
  end

  // The sequencer works on busy as registered here, one cycle old, to keep
  // the inputs off its pick. Busy of an aborted entry never rises again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_any;
    end
  end

  // ===========================================================================
  // Error intake, one event per source per cycle
  // ===========================================================================

  // An event is taken only by an entry running the event's attempt with no
  // error yet; everything else is stale or a later error and is dropped.
  logic     [NumErrSrc-1:0][NumJobs-1:0] hit;
  logic     [  NumJobs-1:0]              wdog_expire;
  logic     [  NumJobs-1:0]              new_err;
  err_rec_t [  NumJobs-1:0]              first_rec;

  always_comb begin
    for (int s = 0; s < NumErrSrc; s++) begin
      for (int j = 0; j < NumJobs; j++) begin
        hit[s][j] = err_event_i[s].valid && err_event_i[s].has_job &&
                    (err_event_i[s].job == JobW'(j)) && run[j] &&
                    (err_event_i[s].attempt == attempt_q[j]);
      end
    end
  end

  for (genvar j = 0; j < NumJobs; j++) begin : g_wdog
    assign wdog_expire[j] = run[j] && wdog_en_q[j] && (timer_q[j] == budget_q[j]);
  end

  // lowest source wins, the watchdog comes last
  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      new_err[j]   = wdog_expire[j];
      first_rec[j] = watchdog_rec(budget_q[j]);
      for (int s = NumErrSrc - 1; s >= 0; s--) begin
        if (hit[s][j]) begin
          new_err[j] = 1'b1;
          first_rec[j] = '{
            cause: err_event_i[s].cause,
            unit: vz_err_unit(s),
            step: err_event_i[s].step,
            limb: err_event_i[s].limb,
            detail: err_event_i[s].detail
          };
        end
      end
    end
  end

  // ===========================================================================
  // Close handshake
  // ===========================================================================

  logic                       close_ok;
  logic       [  NumJobs-1:0] close_retire;
  logic       [  NumJobs-1:0] closing;
  close_rsp_t                 close_rsp_q;

  // An error taken in the request cycle still counts. The events are matched
  // against the request itself rather than through the entry table, which
  // is the same test for a request of the current attempt and a shorter path.
  logic       [NumErrSrc-1:0] close_hit;

  for (genvar s = 0; s < NumErrSrc; s++) begin : g_close_hit
    assign close_hit[s] = err_event_i[s].valid && err_event_i[s].has_job &&
                          (err_event_i[s].job == close_req_i.job) &&
                          (err_event_i[s].attempt == close_req_i.attempt);
  end

  assign close_ok = close_req_i.valid && run[close_req_i.job] &&
                    (attempt_q[close_req_i.job] == close_req_i.attempt) &&
                    !wdog_expire[close_req_i.job] && !(|close_hit);

  for (genvar j = 0; j < NumJobs; j++) begin : g_close
    assign closing[j]      = close_req_i.valid && (close_req_i.job == JobW'(j));
    assign close_retire[j] = close_ok && closing[j];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_rsp_q <= '0;
    end else begin
      close_rsp_q <= '{valid: close_req_i.valid, job: close_req_i.job, ok: close_ok};
    end
  end

  assign close_rsp_o = close_rsp_q;

  // ===========================================================================
  // Retry sequencer
  // ===========================================================================

  typedef struct packed {
    logic            valid;
    logic            retry;
    logic            timeout;
    logic [JobW-1:0] job;
  } seq_t;

  logic [NumJobs-1:0] drain_over_q;
  logic [NumJobs-1:0] retry_left;
  logic [NumJobs-1:0] seq_req;
  logic               seq_valid;
  logic [   JobW-1:0] pick;
  logic               pick_retry;
  logic               pick_timeout;
  seq_t               seq_q;

  // A drained entry retries or faults. One still busy when its drain timer
  // expires faults with quarantine. The current busy is checked as well as
  // the registered one, because a unit may raise busy in the first mask
  // cycle for a command it took just before the mask.
  for (genvar j = 0; j < NumJobs; j++) begin : g_seq
    assign retry_left[j] = (retries_q[j] < regs_i.retry_limit);
    assign seq_req[j]    = (state_q[j] == EntAbort) &&
                           ((!busy_q[j] && !busy_any[j]) || drain_over_q[j]);
  end

  vz_integrity_rr #(
    .Width(NumJobs)
  ) u_seq_rr (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (seq_req),
    .take_i (1'b1),
    .valid_o(seq_valid),
    .idx_o  (pick)
  );

  assign pick_timeout = busy_q[pick] || busy_any[pick];
  assign pick_retry   = !pick_timeout && retry_left[pick];

  // The pick is registered and the outcome built from the entry table in the
  // next cycle. The entry's fields cannot change in between, because it has
  // left the abort state and its outcome is not yet announced.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else begin
      seq_q <= '{valid: seq_valid, retry: pick_retry, timeout: pick_timeout, job: pick};
    end
  end

  // outcome of the picked entry
  retry_t     retry_q;
  job_fault_t fault_q;
  logic       log_valid;
  fault_rec_t log_rec;
  err_rec_t   seq_rec;

  assign seq_rec = rec_q[seq_q.job];

  always_comb begin
    log_valid = seq_q.valid && !seq_q.retry;
    log_rec = '0;
    log_rec.queue = queue_q[seq_q.job];
    log_rec.has_job = 1'b1;
    log_rec.ring_index = ring_q[seq_q.job];
    log_rec.job_tag = tag_q[seq_q.job];
    log_rec.attempts   = (retries_q[seq_q.job] == '1) ? retries_q[seq_q.job] :
                                                        retries_q[seq_q.job] + 1'b1;
    if (seq_q.timeout) begin
      log_rec.cause  = 8'(CauseDrainTimeout);
      log_rec.unit   = 4'(UnitInteg);
      log_rec.detail = 64'(seq_rec.cause);
    end else begin
      log_rec.cause  = seq_rec.cause;
      log_rec.unit   = seq_rec.unit;
      log_rec.step   = seq_rec.step;
      log_rec.limb   = seq_rec.limb;
      log_rec.detail = seq_rec.detail;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q <= '0;
      fault_q <= '0;
    end else begin
      retry_q.valid <= seq_q.valid && seq_q.retry;
      if (seq_q.valid && seq_q.retry) begin
        retry_q.job    <= seq_q.job;
        retry_q.cause  <= seq_rec.cause;
        retry_q.unit   <= seq_rec.unit;
        retry_q.step   <= seq_rec.step;
        retry_q.limb   <= seq_rec.limb;
        retry_q.detail <= seq_rec.detail;
      end
      fault_q.valid <= log_valid;
      if (log_valid) begin
        fault_q.job        <= seq_q.job;
        fault_q.quarantine <= seq_q.timeout;
        fault_q.cause      <= log_rec.cause;
        fault_q.unit       <= log_rec.unit;
        fault_q.step       <= log_rec.step;
        fault_q.limb       <= log_rec.limb;
        fault_q.detail     <= log_rec.detail;
      end
    end
  end

  assign job_retry_o = retry_q;
  assign job_fault_o = fault_q;

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  logic [TimerW-1:0] start_budget;

  assign start_budget = (job_start_i.wdog_budget != '0) ? job_start_i.wdog_budget :
                                                          regs_i.wdog_default;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= {NumJobs{EntIdle}};
      mask_q    <= '0;
      attempt_q <= '0;
      retries_q <= '0;
      budget_q  <= '0;
      wdog_en_q <= '0;
    end else begin
      for (int j = 0; j < NumJobs; j++) begin
        if (job_start_i.valid && (job_start_i.job == JobW'(j))) begin
          state_q[j]   <= EntRun;
          mask_q[j]    <= 1'b0;
          attempt_q[j] <= job_start_i.attempt;
          if (state_q[j] != EntRetry) begin
            retries_q[j] <= '0;
          end
          budget_q[j]  <= start_budget;
          wdog_en_q[j] <= (start_budget != '0);
        end else if (new_err[j]) begin
          state_q[j] <= EntAbort;
          mask_q[j]  <= 1'b1;
        end else if (close_retire[j]) begin
          state_q[j] <= EntIdle;
        end else if (seq_valid && (pick == JobW'(j))) begin
          if (pick_retry) begin
            state_q[j]   <= EntRetry;
            retries_q[j] <= retries_q[j] + 1'b1;
          end else begin
            state_q[j] <= EntRetire;
          end
        end else if (state_q[j] == EntRetire) begin
          // the mask falls only after the command processor saw the fault
          if (fault_q.valid && (fault_q.job == JobW'(j))) begin
            state_q[j] <= fault_q.quarantine ? EntQuarantine : EntIdle;
            mask_q[j]  <= fault_q.quarantine;
          end
        end else if ((state_q[j] == EntQuarantine) && !busy_q[j]) begin
          state_q[j] <= EntIdle;
          mask_q[j]  <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Watchdog and drain timer
  // ===========================================================================

  // One timer per entry: the watchdog while the attempt runs, counting active
  // cycles without progress that are neither waiting for the scratchpad nor
  // for the store engine's turn, and the drain timer once it is aborted. The
  // drain count starts from the registered abort to keep the error intake
  // off the timer, so the first cycle after the abort is never a timeout.
  logic [NumJobs-1:0]             abort_new_q;
  logic                           drain_small;
  logic [NumJobs-1:0][TimerW-1:0] timer_inc;
  logic [NumJobs-1:0]             counting;

  assign drain_small = (regs_i.drain_timeout <= TimerW'(2));
  assign counting    = job_active_i & wdog_en_q & ~xfer_refused_i & ~turn_wait_i;

  for (genvar j = 0; j < NumJobs; j++) begin : g_timer
    assign timer_inc[j] = (timer_q[j] == '1) ? timer_q[j] : timer_q[j] + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q      <= '0;
      abort_new_q  <= '0;
      drain_over_q <= '0;
    end else begin
      abort_new_q <= new_err;
      for (int j = 0; j < NumJobs; j++) begin
        if (job_start_i.valid && (job_start_i.job == JobW'(j))) begin
          timer_q[j] <= '0;
        end else if (state_q[j] == EntRun) begin
          if (job_progress_i[j]) begin
            timer_q[j] <= '0;
          end else if (counting[j]) begin
            timer_q[j] <= timer_q[j] + 1'b1;
          end
        end else if (state_q[j] == EntAbort) begin
          timer_q[j] <= abort_new_q[j] ? TimerW'(2) : timer_inc[j];
        end

        // compare on the next timer value, registered out of the sequencer path
        drain_over_q[j] <= (state_q[j] == EntAbort) &&
                           (abort_new_q[j] ? drain_small :
                                             (timer_inc[j] >= regs_i.drain_timeout));
      end
    end
  end

  // the record follows the intake while the attempt runs and freezes at its error
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NumJobs; j++) begin
      if (job_start_i.valid && (job_start_i.job == JobW'(j))) begin
        queue_q[j] <= job_start_i.queue;
        ring_q[j]  <= job_start_i.ring_index;
        tag_q[j]   <= job_start_i.job_tag;
      end
      if (run[j]) begin
        rec_q[j] <= first_rec[j];
      end
    end
  end

  assign abort_mask_o = mask_q;

  // ===========================================================================
  // Fault records
  // ===========================================================================

  fault_rec_t        fault_head;
  logic       [ 5:0] fault_count;
  logic       [15:0] fault_overflow;
  logic              fault_push;

  vz_integrity_log #(
    .Depth    (LogDepth),
    .OverflowW(16)
  ) u_log (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .job_valid_i(log_valid),
    .job_rec_i  (log_rec),
    .err_event_i(err_event_i),
    .pop_i      (fault_pop_i),
    .head_o     (fault_head),
    .count_o    (fault_count),
    .overflow_o (fault_overflow),
    .push_o     (fault_push)
  );

  // ===========================================================================
  // Counters
  // ===========================================================================

  // Inputs are registered before they are summed. A clear drops what is in
  // flight, so a counter holds exactly the events after its clear cycle.
  logic [NumEccSrc-1:0][7:0] ecc_q;
  logic [NumErrSrc-1:0]      ded_q;
  logic [  NumJobs-1:0]      jerr_q;
  logic [  EccSumW-1:0]      ecc_sum;
  logic [  DedCntW-1:0]      ded_sum;
  logic [  JobCntW-1:0]      jerr_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_q  <= '0;
      ded_q  <= '0;
      jerr_q <= '0;
    end else begin
      ecc_q  <= ctr_clear_i.ecc_corr ? '0 : ecc_corr_i;
      jerr_q <= ctr_clear_i.job_err ? '0 : new_err;
      for (int s = 0; s < NumErrSrc; s++) begin
        ded_q[s] <= !ctr_clear_i.ecc_uncorr && err_event_i[s].valid &&
          ded_cause(err_event_i[s].cause);
      end
    end
  end

  always_comb begin
    ecc_sum  = '0;
    ded_sum  = '0;
    jerr_sum = '0;
    for (int e = 0; e < NumEccSrc; e++) begin
      ecc_sum = ecc_sum + EccSumW'(ecc_q[e]);
    end
    for (int s = 0; s < NumErrSrc; s++) begin
      ded_sum = ded_sum + DedCntW'(ded_q[s]);
    end
    for (int j = 0; j < NumJobs; j++) begin
      jerr_sum = jerr_sum + JobCntW'(jerr_q[j]);
    end
  end

  logic [31:0] ecc_corr_count;
  logic [31:0] ecc_uncorr_count;
  logic [31:0] job_err_count;
  logic [31:0] retry_count;

  vz_integrity_ctr #(
    .IncW  (EccSumW),
    .CountW(32)
  ) u_ctr_ecc_corr (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(ctr_clear_i.ecc_corr),
    .inc_i  (ecc_sum),
    .count_o(ecc_corr_count)
  );

  vz_integrity_ctr #(
    .IncW  (DedCntW),
    .CountW(32)
  ) u_ctr_ecc_uncorr (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(ctr_clear_i.ecc_uncorr),
    .inc_i  (ded_sum),
    .count_o(ecc_uncorr_count)
  );

  vz_integrity_ctr #(
    .IncW  (JobCntW),
    .CountW(32)
  ) u_ctr_job_err (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(ctr_clear_i.job_err),
    .inc_i  (jerr_sum),
    .count_o(job_err_count)
  );

  vz_integrity_ctr #(
    .IncW  (1),
    .CountW(32)
  ) u_ctr_retries (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(ctr_clear_i.retry),
    .inc_i  (retry_q.valid),
    .count_o(retry_count)
  );

  always_comb begin
    status_o                = '0;
    status_o.ecc_corr       = ecc_corr_count;
    status_o.ecc_uncorr     = ecc_uncorr_count;
    status_o.job_err        = job_err_count;
    status_o.retries        = retry_count;
    status_o.fault_count    = fault_count;
    status_o.fault_overflow = fault_overflow;
    status_o.fault_push     = fault_push;
    status_o.fault_head     = fault_head;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  if (Cfg.NumJobs != NumJobs) begin : gen_jobs_check
    $error("vz_integrity: Cfg.NumJobs must equal NumJobs");
  end

  // one outcome per attempt, tracked beside the design
  logic [NumJobs-1:0] outcome_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_q <= '0;
    end else begin
      for (int j = 0; j < NumJobs; j++) begin
        if (job_start_i.valid && (job_start_i.job == JobW'(j))) begin
          outcome_q[j] <= 1'b0;
        end else if ((close_rsp_q.valid && close_rsp_q.ok && (close_rsp_q.job == JobW'(j))) ||
                     (retry_q.valid && (retry_q.job == JobW'(j))) ||
                     (fault_q.valid && (fault_q.job == JobW'(j)))) begin
          outcome_q[j] <= 1'b1;
        end
      end
    end
  end

  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  for (genvar j = 0; j < NumJobs; j++) begin : g_assert
    a_mask_in_use: assert property (@(posedge clk_i) disable iff (!rst_ni)
      mask_q[j] |-> (state_q[j] inside {EntAbort, EntRetry, EntRetire, EntQuarantine}));

    a_one_outcome: assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((close_rsp_q.valid && close_rsp_q.ok && (close_rsp_q.job == JobW'(j))) ||
       (retry_q.valid && (retry_q.job == JobW'(j))) ||
       (fault_q.valid && (fault_q.job == JobW'(j)))) |-> !outcome_q[j]);

    a_restart_after_retry: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (job_start_i.valid && (job_start_i.job == JobW'(j)) && (state_q[j] == EntRetry)) |->
        outcome_q[j] || (retry_q.valid && (retry_q.job == JobW'(j))));

    a_start_after_outcome: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (job_start_i.valid && (job_start_i.job == JobW'(j))) |->
        (state_q[j] inside {EntIdle, EntRetry}));
  end

  a_retry_not_busy: assert property (@(posedge clk_i) disable iff (!rst_ni)
    retry_q.valid |-> !busy_any[retry_q.job]);

  a_fault_not_busy: assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_q.valid && !fault_q.quarantine |-> !busy_any[fault_q.job]);

  a_one_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(retry_q.valid && fault_q.valid));

  a_close_next: assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_req_i.valid |=> close_rsp_q.valid && (close_rsp_q.job == $past(close_req_i.job)));

  a_close_only_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !close_req_i.valid |=> !close_rsp_q.valid);

  a_close_current: assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_req_i.valid |-> (state_q[close_req_i.job] != EntIdle) &&
                          (attempt_q[close_req_i.job] == close_req_i.attempt));

  a_inputs_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({job_start_i.valid, close_req_i.valid, fault_pop_i, job_active_i,
                 job_progress_i, xfer_refused_i, turn_wait_i, unit_busy_i}));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
