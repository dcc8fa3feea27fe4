// =============================================================================
// tb_vz_integrity.sv : integrity unit testbench against a cycle model
// =============================================================================

`timescale 1ns / 1ps

module tb_vz_integrity;
  import vz_pkg::*;

  localparam time ClkPeriod = 10ns;
  localparam int unsigned MaxCycles = 1_000_000;
  localparam int unsigned RandSeed = 32'h1f2e_3d4c;
  localparam int unsigned RandCycles = 200_000;
  localparam int unsigned LogDepth = 32;
  localparam int unsigned ShowErrors = 20;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                       clk;
  logic                                       rst_n;
  vz_regs_t                                   regs;
  ctr_clear_t                                 clr;
  logic                                       pop;
  integ_status_t                              status;
  err_event_t    [NumErrSrc-1:0]              ev;
  logic          [NumEccSrc-1:0][        7:0] ecc;
  job_start_t                                 start;
  logic          [  NumJobs-1:0]              active;
  logic          [  NumJobs-1:0]              progress;
  logic          [  NumJobs-1:0]              refused;
  logic          [  NumJobs-1:0]              turn_wait;
  logic          [  NumExec-1:0][NumJobs-1:0] busy;
  logic          [  NumJobs-1:0]              mask;
  close_req_t                                 creq;
  close_rsp_t                                 crsp;
  retry_t                                     retry;
  job_fault_t                                 fault;

  vz_integrity #(
    .Cfg(VzSimCfg)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .regs_i        (regs),
    .ctr_clear_i   (clr),
    .fault_pop_i   (pop),
    .status_o      (status),
    .err_event_i   (ev),
    .ecc_corr_i    (ecc),
    .job_start_i   (start),
    .job_active_i  (active),
    .job_progress_i(progress),
    .xfer_refused_i(refused),
    .turn_wait_i   (turn_wait),
    .unit_busy_i   (busy),
    .abort_mask_o  (mask),
    .close_req_i   (creq),
    .close_rsp_o   (crsp),
    .job_retry_o   (retry),
    .job_fault_o   (fault)
  );

  initial clk = 1'b0;
  always #(ClkPeriod / 2) clk = ~clk;

  // ===========================================================================
  // Model of the rules
  // ===========================================================================

  typedef enum logic [2:0] {
    MIdle,
    MRun,
    MAbort,
    MRetry,
    MRetire,
    MQuarantine
  } mstate_e;

  typedef struct packed {
    logic [7:0]  cause;
    logic [3:0]  unit;
    logic [3:0]  step;
    logic [6:0]  limb;
    logic [63:0] detail;
  } mrec_t;

  typedef struct packed {
    mstate_e     st;
    logic        mask;
    logic [3:0]  attempt;
    logic [3:0]  retries;
    logic [31:0] budget;
    logic [31:0] timer;
    logic        drain_over;
    logic [3:0]  queue_num;
    logic [15:0] ring;
    logic [31:0] tag;
    mrec_t       rec;
  } ment_t;

  ment_t m[NumJobs];
  int m_seq_ptr;
  struct packed {
    logic       valid;
    logic       retry;
    logic       timeout;
    logic [4:0] job;
  } m_seq;
  logic m_job_occ;
  fault_rec_t m_job_rec;
  logic [NumErrSrc-1:0] m_loose_occ;
  fault_rec_t m_loose_rec[NumErrSrc];
  fault_rec_t m_fifo[$];
  logic [NumJobs-1:0] m_busy_prev;

  // counters: registered input, registered increment, count, except the
  // dropped records, counted from the cycle after the drop
  longint m_ecc_a;
  longint m_ecc_inc;
  longint m_ecc_cnt;
  longint m_ded_a;
  longint m_ded_inc;
  longint m_ded_cnt;
  longint m_jerr_a;
  longint m_jerr_inc;
  longint m_jerr_cnt;
  longint m_retry_inc;
  longint m_retry_cnt;
  longint m_ovf_cnt;

  // expected registered outputs
  logic [NumJobs-1:0] x_mask;
  close_rsp_t x_crsp;
  retry_t x_retry;
  job_fault_t x_fault;
  fault_rec_t x_head;
  int x_count;

  // what the last cycle did, for directed checks
  logic [NumJobs-1:0] last_new_err;

  function automatic longint sat(input longint value, input int bits);
    longint top;
    top = (longint'(1) << bits) - 1;
    return (value > top) ? top : value;
  endfunction

  function automatic logic is_ded(input logic [7:0] cause);
    return cause inside {8'd6, 8'd7, 8'd19, 8'd20};
  endfunction

  // unit numbers of the sources, with both command processor ports as unit 1
  function automatic logic [3:0] src_unit(input int s);
    return (s == ErrCpl) ? 4'd1 : 4'(s + 1);
  endfunction

  function automatic logic is_queue_err(input logic [7:0] cause);
    return cause inside {8'd13, 8'd21, 8'd22};
  endfunction

  task automatic model_reset();
    for (int j = 0; j < NumJobs; j++) begin
      m[j]    = '0;
      m[j].st = MIdle;
    end
    m_seq_ptr   = 0;
    m_seq       = '0;
    m_job_occ   = 1'b0;
    m_job_rec   = '0;
    m_loose_occ = '0;
    m_fifo.delete();
    m_busy_prev  = '0;
    m_ecc_a      = 0;
    m_ecc_inc    = 0;
    m_ecc_cnt    = 0;
    m_ded_a      = 0;
    m_ded_inc    = 0;
    m_ded_cnt    = 0;
    m_jerr_a     = 0;
    m_jerr_inc   = 0;
    m_jerr_cnt   = 0;
    m_retry_inc  = 0;
    m_retry_cnt  = 0;
    m_ovf_cnt    = 0;
    x_mask       = '0;
    x_crsp       = '0;
    x_retry      = '0;
    x_fault      = '0;
    x_head       = '0;
    x_count      = 0;
    last_new_err = '0;
  endtask

  // one clock edge of the model, from the inputs of the cycle
  task automatic model_step();
    logic       [NumJobs-1:0] new_err;
    mrec_t                    err_rec    [NumJobs];
    logic       [NumJobs-1:0] busy_any;
    logic                     close_ok;
    fault_rec_t               entering   [$];
    int                       room;
    int                       lost;
    int                       pick;
    logic                     found;
    logic                     do_retry;
    logic                     do_timeout;
    fault_rec_t               rec;
    ment_t                    nx         [NumJobs];
    close_rsp_t               n_crsp;
    retry_t                   n_retry;
    job_fault_t               n_fault;
    longint                   ecc_in;
    longint                   ded_in;
    longint                   jerr_in;

    for (int j = 0; j < NumJobs; j++) begin
      busy_any[j] = 1'b0;
      for (int u = 0; u < NumExec; u++) begin
        busy_any[j] |= busy[u][j];
      end
      nx[j] = m[j];
    end

    // first error of the attempt: sources in order, watchdog last
    new_err = '0;
    for (int s = 0; s < NumErrSrc; s++) begin
      if (ev[s].valid && ev[s].has_job) begin
        automatic int j = int'(ev[s].job);
        if ((m[j].st == MRun) && (m[j].attempt == ev[s].attempt) && !new_err[j]) begin
          new_err[j] = 1'b1;
          err_rec[j] = '{
            cause: ev[s].cause,
            unit: src_unit(s),
            step: ev[s].step,
            limb: ev[s].limb,
            detail: ev[s].detail
          };
        end
      end
    end
    for (int j = 0; j < NumJobs; j++) begin
      if (!new_err[j] && (m[j].st == MRun) && (m[j].budget != 0) &&
          (m[j].timer == m[j].budget)) begin
        new_err[j] = 1'b1;
        err_rec[j] = '{cause: 8'd14, unit: 4'd9, step: '0, limb: '0, detail: 64'(m[j].budget)};
      end
    end
    last_new_err = new_err;

    // close
    n_crsp       = '0;
    close_ok     = 1'b0;
    if (creq.valid) begin
      close_ok = (m[creq.job].st == MRun) && (m[creq.job].attempt == creq.attempt) &&
                 !new_err[creq.job];
      n_crsp = '{valid: 1'b1, job: creq.job, ok: close_ok};
    end

    // records of the last cycle enter together, the job record first and
    // then the sources in order, with the room left before this cycle's pop
    entering.delete();
    if (m_job_occ) entering.push_back(m_job_rec);
    for (int s = 0; s < NumErrSrc; s++) begin
      if (m_loose_occ[s]) entering.push_back(m_loose_rec[s]);
    end
    room = LogDepth - m_fifo.size();
    lost = (entering.size() > room) ? entering.size() - room : 0;

    // outcome of last cycle's pick, built from the entry table as it is now
    n_retry = '0;
    n_fault = '0;
    rec     = '0;
    if (m_seq.valid && m_seq.retry) begin
      automatic int k = m_seq.job;
      n_retry = '{
        valid: 1'b1,
        job: 5'(k),
        cause: m[k].rec.cause,
        unit: m[k].rec.unit,
        step: m[k].rec.step,
        limb: m[k].rec.limb,
        detail: m[k].rec.detail
      };
    end else if (m_seq.valid) begin
      automatic int k = m_seq.job;
      rec.queue      = m[k].queue_num;
      rec.has_job    = 1'b1;
      rec.ring_index = m[k].ring;
      rec.job_tag    = m[k].tag;
      rec.attempts   = (m[k].retries == 4'hf) ? 4'hf : m[k].retries + 4'd1;
      if (m_seq.timeout) begin
        rec.cause  = 8'd16;
        rec.unit   = 4'd9;
        rec.detail = 64'(m[k].rec.cause);
      end else begin
        rec.cause  = m[k].rec.cause;
        rec.unit   = m[k].rec.unit;
        rec.step   = m[k].rec.step;
        rec.limb   = m[k].rec.limb;
        rec.detail = m[k].rec.detail;
      end
      n_fault = '{
        valid: 1'b1,
        job: 5'(k),
        quarantine: m_seq.timeout,
        cause: rec.cause,
        unit: rec.unit,
        step: rec.step,
        limb: rec.limb,
        detail: rec.detail
      };
    end

    // retry sequencer: drained entries, or busy ones past the drain timeout
    found = 1'b0;
    pick  = 0;
    for (int i = 0; i < NumJobs; i++) begin
      automatic int   j = (m_seq_ptr + i) % NumJobs;
      automatic logic ready;
      ready = (m[j].st == MAbort) && (!m_busy_prev[j] || m[j].drain_over);
      if (!found && ready) begin
        found = 1'b1;
        pick  = j;
      end
    end
    do_retry   = 1'b0;
    do_timeout = 1'b0;
    if (found) begin
      m_seq_ptr  = (pick + 1) % NumJobs;
      do_timeout = m_busy_prev[pick];
      do_retry   = !do_timeout && (m[pick].retries < regs.retry_limit);
    end
    m_seq = '{valid: found, retry: do_retry, timeout: do_timeout, job: pick};

    // entry updates
    for (int j = 0; j < NumJobs; j++) begin
      if (start.valid && (32'(start.job) == j)) begin
        nx[j].st      = MRun;
        nx[j].mask    = 1'b0;
        nx[j].attempt = start.attempt;
        if (m[j].st != MRetry) nx[j].retries = 0;
        nx[j].budget    = (start.wdog_budget != 0) ? start.wdog_budget : regs.wdog_default;
        nx[j].timer     = 0;
        nx[j].queue_num = start.queue;
        nx[j].ring      = start.ring_index;
        nx[j].tag       = start.job_tag;
      end else if (new_err[j]) begin
        nx[j].st    = MAbort;
        nx[j].mask  = 1'b1;
        nx[j].timer = 1;
        nx[j].rec   = err_rec[j];
      end else if (close_ok && (32'(creq.job) == j)) begin
        nx[j].st = MIdle;
      end else if (found && (pick == j)) begin
        if (do_retry) begin
          nx[j].st      = MRetry;
          nx[j].retries = m[j].retries + 1;
        end else begin
          nx[j].st = MRetire;
        end
      end else if (m[j].st == MRun) begin
        if (progress[j]) nx[j].timer = 0;
        else if (active[j] && !refused[j] && !turn_wait[j] && (m[j].budget != 0)) begin
          nx[j].timer = m[j].timer + 1;
        end
      end else if (m[j].st == MAbort) begin
        if (m[j].timer != 32'hffff_ffff) nx[j].timer = m[j].timer + 1;
      end else if (m[j].st == MRetire) begin
        if (x_fault.valid && (32'(x_fault.job) == j)) begin
          nx[j].st   = x_fault.quarantine ? MQuarantine : MIdle;
          nx[j].mask = x_fault.quarantine;
        end
      end else if (m[j].st == MQuarantine) begin
        if (!m_busy_prev[j]) begin
          nx[j].st   = MIdle;
          nx[j].mask = 1'b0;
        end
      end
    end

    // records of this cycle
    m_job_occ = n_fault.valid;
    m_job_rec = rec;
    for (int s = 0; s < NumErrSrc; s++) begin
      m_loose_occ[s] = ev[s].valid && !ev[s].has_job;
      if (m_loose_occ[s]) begin
        fault_rec_t r;
        r        = '0;
        r.cause  = ev[s].cause;
        r.unit   = src_unit(s);
        r.step   = ev[s].step;
        r.limb   = ev[s].limb;
        r.detail = ev[s].detail;
        if (is_queue_err(ev[s].cause)) begin
          r.queue      = ev[s].queue;
          r.ring_index = ev[s].detail[15:0];
        end
        m_loose_rec[s] = r;
      end
    end

    // record queue, shown from the cycle after the edge
    if (pop && (m_fifo.size() != 0)) begin
      void'(m_fifo.pop_front());
    end
    for (int i = 0; i < entering.size() - lost; i++) begin
      m_fifo.push_back(entering[i]);
    end
    x_head  = (m_fifo.size() != 0) ? m_fifo[0] : '0;
    x_count = m_fifo.size();

    // counters
    ecc_in       = 0;
    ded_in       = 0;
    jerr_in      = 0;
    for (int e = 0; e < NumEccSrc; e++) ecc_in += longint'(ecc[e]);
    for (int s = 0; s < NumErrSrc; s++) begin
      if (ev[s].valid && is_ded(ev[s].cause)) ded_in++;
    end
    for (int j = 0; j < NumJobs; j++) jerr_in += new_err[j];

    if (clr.ecc_corr) begin
      m_ecc_cnt = 0;
      m_ecc_inc = 0;
      m_ecc_a   = 0;
    end else begin
      m_ecc_cnt = sat(m_ecc_cnt + m_ecc_inc, 32);
      m_ecc_inc = m_ecc_a;
      m_ecc_a   = ecc_in;
    end
    if (clr.ecc_uncorr) begin
      m_ded_cnt = 0;
      m_ded_inc = 0;
      m_ded_a   = 0;
    end else begin
      m_ded_cnt = sat(m_ded_cnt + m_ded_inc, 32);
      m_ded_inc = m_ded_a;
      m_ded_a   = ded_in;
    end
    if (clr.job_err) begin
      m_jerr_cnt = 0;
      m_jerr_inc = 0;
      m_jerr_a   = 0;
    end else begin
      m_jerr_cnt = sat(m_jerr_cnt + m_jerr_inc, 32);
      m_jerr_inc = m_jerr_a;
      m_jerr_a   = jerr_in;
    end
    if (clr.retry) begin
      m_retry_cnt = 0;
      m_retry_inc = 0;
    end else begin
      m_retry_cnt = sat(m_retry_cnt + m_retry_inc, 32);
      m_retry_inc = longint'(x_retry.valid);
    end
    m_ovf_cnt = sat(m_ovf_cnt + longint'(lost), 16);

    // drain timeout, judged on the cycles since the abort in the next cycle,
    // never in the first one
    for (int j = 0; j < NumJobs; j++) begin
      nx[j].drain_over = (nx[j].st == MAbort) && (nx[j].timer >= 2) &&
                         (nx[j].timer >= regs.drain_timeout);
    end

    // commit, the sequencer sees busy one cycle late
    m_busy_prev = busy_any;
    for (int j = 0; j < NumJobs; j++) begin
      m[j]      = nx[j];
      x_mask[j] = nx[j].mask;
    end
    x_crsp  = n_crsp;
    x_retry = n_retry;
    x_fault = n_fault;
  endtask

  // the retry of entry j has been announced, so it may restart
  function automatic bit retry_announced(input int j);
    return (m[j].st == MRetry) && !(m_seq.valid && (32'(m_seq.job) == j));
  endfunction

  // ===========================================================================
  // Comparison
  // ===========================================================================

  int unsigned errors;
  int unsigned checks;
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;

  `include "vz_unit_select.svh"

  task automatic mismatch(input string what, input longint got, input longint exp);
    errors++;
    if (errors <= ShowErrors) begin
      $display("[%0d] MISMATCH %s: got %0h expected %0h", cycle, what, got, exp);
    end
  endtask

  task automatic compare();
    fault_rec_t exp_head;
    checks++;
    if (mask !== x_mask) mismatch("abort_mask", longint'(mask), longint'(x_mask));
    if ((crsp.valid !== x_crsp.valid) || (x_crsp.valid && (crsp !== x_crsp))) begin
      mismatch("close_rsp", longint'(crsp), longint'(x_crsp));
    end
    if ((retry.valid !== x_retry.valid) || (x_retry.valid && (retry !== x_retry))) begin
      mismatch("job_retry", longint'(retry), longint'(x_retry));
    end
    if (fault.valid !== x_fault.valid) begin
      mismatch("job_fault.valid", longint'(fault.valid), longint'(x_fault.valid));
    end else if (x_fault.valid && (fault !== x_fault)) begin
      mismatch("job_fault.job", longint'(fault.job), longint'(x_fault.job));
      mismatch("job_fault.cause", longint'(fault.cause), longint'(x_fault.cause));
      mismatch("job_fault.detail", longint'(fault.detail), longint'(x_fault.detail));
    end
    exp_head = x_head;
    if (status.fault_head !== exp_head) begin
      mismatch("fault_head.cause", longint'(status.fault_head.cause), longint'(exp_head.cause));
      mismatch("fault_head.detail", longint'(status.fault_head.detail), longint'(exp_head.detail));
    end
    if (status.fault_count !== 6'(x_count)) begin
      mismatch("fault_count", longint'(status.fault_count), longint'(x_count));
    end
    if (status.fault_overflow !== 16'(m_ovf_cnt)) begin
      mismatch("fault_overflow", longint'(status.fault_overflow), m_ovf_cnt);
    end
    if (status.ecc_corr !== 32'(m_ecc_cnt))
      mismatch("ecc_corr", longint'(status.ecc_corr), m_ecc_cnt);
    if (status.ecc_uncorr !== 32'(m_ded_cnt)) begin
      mismatch("ecc_uncorr", longint'(status.ecc_uncorr), m_ded_cnt);
    end
    if (status.job_err !== 32'(m_jerr_cnt))
      mismatch("job_err", longint'(status.job_err), m_jerr_cnt);
    if (status.retries !== 32'(m_retry_cnt))
      mismatch("retries", longint'(status.retries), m_retry_cnt);
  endtask

  // The model takes the edge beside the DUT, and the outputs are compared
  // at the falling edge, when both have settled.
  bit model_on;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && model_on) begin
      model_step();
    end
  end

  always @(negedge clk) begin
    if (rst_n && model_on) begin
      compare();
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  // inputs are set after a rising edge and held for the cycle
  task automatic idle_inputs();
    ev       = '0;
    ecc      = '0;
    start    = '0;
    progress = '0;
    creq     = '0;
    pop      = 1'b0;
    clr      = '0;
  endtask

  task automatic tick();
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  task automatic ticks(input int n);
    repeat (n) tick();
  endtask

  task automatic do_reset();
    model_on = 1'b0;
    rst_n    = 1'b0;
    idle_inputs();
    active    = '0;
    refused   = '0;
    turn_wait = '0;
    busy      = '0;
    repeat (3) @(posedge clk);
    #3;
    rst_n = 1'b1;
    model_reset();
    model_on = 1'b1;
  endtask

  task automatic set_regs(input int limit, input int wdog, input int drain);
    regs               = '0;
    regs.retry_limit   = 4'(limit);
    regs.wdog_default  = 32'(wdog);
    regs.drain_timeout = 32'(drain);
  endtask

  task automatic start_job(input int j, input int attempt, input int budget);
    start.valid       = 1'b1;
    start.job         = 5'(j);
    start.attempt     = 4'(attempt);
    start.queue       = 4'(j % NumQueues);
    start.ring_index  = 16'(j * 7 + attempt);
    start.job_tag     = 32'hbeef_0000 + 32'(j);
    start.wdog_budget = 32'(budget);
  endtask

  task automatic job_event(input int s, input int j, input int attempt, input int cause,
                           input int step = 1, input int limb = 2);
    ev[s].valid   = 1'b1;
    ev[s].has_job = 1'b1;
    ev[s].job     = 5'(j);
    ev[s].attempt = 4'(attempt);
    ev[s].queue   = 4'(j % NumQueues);
    ev[s].cause   = 8'(cause);
    ev[s].step    = 4'(step);
    ev[s].limb    = 7'(limb);
    ev[s].detail  = {32'(s), 32'(cause)};
  endtask

  task automatic loose_event(input int s, input int cause, input int queue, input int detail);
    ev[s].valid   = 1'b1;
    ev[s].has_job = 1'b0;
    ev[s].job     = '0;
    ev[s].attempt = '0;
    ev[s].queue   = 4'(queue);
    ev[s].cause   = 8'(cause);
    ev[s].step    = '0;
    ev[s].limb    = '0;
    ev[s].detail  = 64'(detail);
  endtask

  task automatic close_job(input int j, input int attempt);
    creq.valid   = 1'b1;
    creq.job     = 5'(j);
    creq.attempt = 4'(attempt);
  endtask

  // waits for the pulse of the given kind on entry j, returns the cycles taken
  task automatic wait_outcome(input int j, input bit want_fault, input int limit,
                              output int waited);
    waited = 0;
    while (waited < limit) begin
      if (!want_fault && retry.valid && (retry.job == 5'(j))) break;
      if (want_fault && fault.valid && (fault.job == 5'(j))) break;
      tick();
      waited++;
    end
  endtask

  // drains the record queue through FAULT_POP
  task automatic drain_records();
    while (status.fault_count != 0) begin
      pop = 1'b1;
      tick();
      tick();
    end
  endtask

  // ===========================================================================
  // Scenario bookkeeping
  // ===========================================================================

  int unsigned scen_errors;
  string       scen_name;
  bit          scen_ok;

  task automatic begin_scenario(input string name);
    scen_name   = name;
    scen_errors = errors;
    scen_ok     = 1'b1;
  endtask

  task automatic expect_true(input bit cond, input string what);
    if (!cond) begin
      scen_ok = 1'b0;
      $display("[%0d] CHECK FAILED %s: %s", cycle, scen_name, what);
    end
  endtask

  task automatic end_scenario();
    if (scen_ok && (errors == scen_errors)) begin
      passed++;
      $display("PASS %s", scen_name);
    end else begin
      failed++;
      $display("FAIL %s", scen_name);
    end
  endtask

  // ===========================================================================
  // Directed scenarios
  // ===========================================================================

  // several sources on one job in one cycle, then a later error
  task automatic scen_first_error();
    int waited;
    begin_scenario("first error wins");
    set_regs(0, 1000, 200);
    start_job(3, 0, 0);
    tick();
    active[3] = 1'b1;
    ticks(4);
    job_event(ErrVmu, 3, 0, 1);
    job_event(ErrStore, 3, 0, 10, 5, 9);
    job_event(ErrAut, 3, 0, 3);
    busy[ExecNtt][3] = 1'b1;
    tick();
    expect_true(mask[3] == 1'b1, "abort mask one cycle after the event");
    job_event(ErrCmd, 3, 0, 12);
    tick();
    active[3]        = 1'b0;
    busy[ExecNtt][3] = 1'b0;
    wait_outcome(3, 1'b1, 50, waited);
    expect_true(
      fault.valid && (fault.cause == 8'd10) && (fault.unit == 4'(UnitStore)) &&
                (fault.step == 4'd5) && (fault.limb == 7'd9) && !fault.quarantine,
      "fault reports the store error");
    tick();
    ticks(3);
    expect_true(
      status.fault_head.cause == 8'd10 && status.fault_head.has_job &&
                status.fault_head.attempts == 4'd1 &&
                status.fault_head.job_tag == 32'hbeef_0003,
      "fault record of the store error");
    expect_true(status.job_err == 32'd1, "one job error counted");
    drain_records();
    ticks(4);
    end_scenario();
  endtask

  // events for an idle entry or another attempt are dropped
  task automatic scen_stale();
    logic [31:0] err0;
    begin_scenario("stale events dropped");
    set_regs(1, 1000, 200);
    job_event(ErrLoad, 4, 0, 8);
    start_job(5, 2, 0);
    tick();
    expect_true(mask[4] == 1'b0, "idle entry not aborted");
    job_event(ErrNtt, 5, 1, 1);
    job_event(ErrLoad, 4, 2, 8);
    tick();
    ticks(2);
    expect_true(mask[5] == 1'b0 && mask[4] == 1'b0, "old attempt and idle entry dropped");
    err0 = status.job_err;
    job_event(ErrNtt, 5, 2, 2);
    tick();
    expect_true(mask[5] == 1'b1, "current attempt taken");
    ticks(3);
    expect_true(status.job_err == err0 + 32'd1, "only the current attempt counted");
    // the retry and restart close out the entry
    while (!retry_announced(5)) tick();
    start_job(5, 3, 0);
    tick();
    ticks(2);
    close_job(5, 3);
    tick();
    expect_true(crsp.valid && crsp.ok && crsp.job == 5'd5, "restarted attempt closes OK");
    ticks(2);
    end_scenario();
  endtask

  // retries up to RETRY_LIMIT, then FAULT with the record of the last attempt
  task automatic scen_retry_limit();
    int waited;
    int ret0;
    begin_scenario("retry up to the limit then fault");
    set_regs(2, 1000, 500);
    clr = '{ecc_corr: 1'b0, ecc_uncorr: 1'b0, job_err: 1'b1, retry: 1'b1};
    start_job(7, 0, 0);
    tick();
    for (int a = 0; a < 3; a++) begin
      busy[ExecLoad][7] = 1'b1;
      active[7]         = 1'b1;
      ticks(3);
      job_event(ErrNtt, 7, a, 2, a, a + 4);
      tick();
      expect_true(mask[7], "aborted");
      active[7] = 1'b0;
      ticks(6);
      expect_true(!retry.valid && !fault.valid, "no outcome while busy");
      busy[ExecLoad][7] = 1'b0;
      if (a < 2) begin
        wait_outcome(7, 1'b0, 10, waited);
        expect_true(retry.valid && retry.job == 5'd7, "retry pulse");
        expect_true(waited == 3, "retry three cycles after the drain");
        tick();
        ticks(2);
        expect_true(mask[7], "mask held until the restart");
        start_job(7, a + 1, 0);
        tick();
        tick();
        expect_true(!mask[7], "mask cleared at the restart");
      end else begin
        wait_outcome(7, 1'b1, 10, waited);
        expect_true(fault.valid && fault.cause == 8'd2 && fault.step == 4'd2 && fault.limb == 7'd6,
                    "fault after the last retry");
        expect_true(mask[7], "mask held in the cycle of the fault pulse");
        tick();
        expect_true(!mask[7], "mask cleared at retirement");
      end
    end
    ticks(4);
    expect_true(status.retries == 32'd2, "two retries counted");
    expect_true(status.job_err == 32'd3, "three aborts counted");
    expect_true(status.fault_head.attempts == 4'd3, "three attempts recorded");
    drain_records();
    end_scenario();
  endtask

  // a stuck transaction past DRAIN_TIMEOUT quarantines the entry
  task automatic scen_drain_timeout();
    int waited;
    int t0;
    begin_scenario("drain timeout with quarantine");
    set_regs(3, 1000, 40);
    start_job(9, 0, 0);
    tick();
    busy[ExecStore][9] = 1'b1;
    ticks(2);
    job_event(ErrStore, 9, 0, 11, 3, 1);
    tick();
    t0 = int'(cycle);
    wait_outcome(9, 1'b1, 100, waited);
    expect_true(
      fault.valid && fault.quarantine && fault.cause == 8'd16 &&
                fault.unit == 4'd9 && fault.detail == 64'd11,
      "drain timeout fault");
    expect_true((int'(cycle) - t0) >= 40 && (int'(cycle) - t0) <= 42, "after DRAIN_TIMEOUT");
    tick();
    expect_true(mask[9], "quarantined entry stays masked");
    ticks(30);
    expect_true(mask[9] && !retry.valid && !fault.valid, "no retry while quarantined");
    busy[ExecStore][9] = 1'b0;
    tick();
    tick();
    expect_true(!mask[9], "mask falls when the entry is no longer busy");
    // the entry is usable again
    start_job(9, 0, 0);
    tick();
    close_job(9, 0);
    tick();
    expect_true(crsp.valid && crsp.ok, "reused entry closes OK");
    ticks(3);
    expect_true(status.fault_head.cause == 8'd16 && status.fault_head.unit == 4'd9,
                "drain timeout record");
    drain_records();
    end_scenario();
  endtask

  // progress restarts the watchdog, a queued job never times out
  task automatic scen_watchdog();
    int waited;
    int t0;
    begin_scenario("watchdog with progress restarts");
    set_regs(0, 7, 100);
    start_job(11, 0, 10);
    tick();
    start_job(12, 0, 5);
    tick();
    start_job(13, 0, 0);
    tick();
    // entry 11 progresses every 8 cycles, entry 12 is queued
    active[11] = 1'b1;
    for (int i = 0; i < 64; i++) begin
      if (i % 8 == 7) progress[11] = 1'b1;
      tick();
    end
    expect_true(!mask[11] && !mask[12] && !mask[13], "no expiry with progress or while queued");
    // active without progress: expiry in the cycle after the tenth counted cycle
    t0 = int'(cycle);
    while (!mask[11] && (int'(cycle) - t0) < 40) tick();
    expect_true(mask[11] && (int'(cycle) - t0) == 11, "watchdog after ten cycles");
    active[11] = 1'b0;
    // entry 13 runs with the default budget of seven
    active[13] = 1'b1;
    t0         = int'(cycle);
    while (!mask[13] && (int'(cycle) - t0) < 40) tick();
    expect_true(mask[13] && (int'(cycle) - t0) == 8, "default budget");
    active[13] = 1'b0;
    wait_outcome(13, 1'b1, 20, waited);
    expect_true(fault.valid && fault.cause == 8'd14 && fault.unit == 4'd9, "watchdog cause");
    // paused counting: inactive cycles do not count or restart
    start_job(11, 0, 6);
    tick();
    active[11] = 1'b1;
    ticks(4);
    active[11] = 1'b0;
    ticks(20);
    active[11] = 1'b1;
    t0         = int'(cycle);
    while (!mask[11] && (int'(cycle) - t0) < 40) tick();
    expect_true(mask[11] && (int'(cycle) - t0) == 3, "counting resumes after a pause");
    active[11] = 1'b0;
    wait_outcome(11, 1'b1, 20, waited);
    ticks(4);
    // refused transfer beats: those cycles neither count nor restart
    start_job(11, 0, 6);
    tick();
    active[11] = 1'b1;
    ticks(3);
    refused[11] = 1'b1;
    ticks(30);
    expect_true(!mask[11], "refused cycles do not count");
    refused[11] = 1'b0;
    t0          = int'(cycle);
    while (!mask[11] && (int'(cycle) - t0) < 40) tick();
    expect_true(mask[11] && (int'(cycle) - t0) == 4, "counting resumes after refused cycles");
    active[11] = 1'b0;
    ticks(200);
    expect_true(!mask[12], "queued job never timed out");
    close_job(12, 0);
    tick();
    expect_true(crsp.valid && crsp.ok, "queued job closes OK");
    drain_records();
    end_scenario();
  endtask

  // A ready STORE waiting its turn pauses the watchdog. When the store
  // engine stalls, the turn waits fall and every waiting job expires at its
  // own budget.
  task automatic scen_turn_wait();
    int t0;
    int expired [3];
    bit faulted [3];
    begin_scenario("turn waits pause the watchdog until the store engine stalls");
    set_regs(0, 1000, 100);
    for (int k = 0; k < 3; k++) begin
      start_job(14 + k, 1, 20 + 4 * k);
      tick();
    end
    for (int k = 0; k < 3; k++) begin
      active[14 + k]    = 1'b1;
      turn_wait[14 + k] = 1'b1;
    end
    // entry 16 is served and counts on its own until its limb finishes
    turn_wait[16] = 1'b0;
    ticks(20);
    progress[16] = 1'b1;
    tick();
    turn_wait[16] = 1'b1;
    ticks(200);
    expect_true(mask[16:14] == '0, "no expiry while the turns wait");
    // a turn wait neither counts nor restarts
    turn_wait[14] = 1'b0;
    ticks(10);
    turn_wait[14] = 1'b1;
    ticks(50);
    expect_true(mask[16:14] == '0, "counting pauses again with the turn wait");
    // engine stalled: every waiting job counts again
    turn_wait = '0;
    t0        = int'(cycle);
    expired   = '{default: -1};
    faulted   = '{default: 1'b0};
    while ((int'(cycle) - t0) < 60) begin
      for (int k = 0; k < 3; k++) begin
        if (mask[14 + k] && expired[k] < 0) begin
          expired[k]     = int'(cycle) - t0;
          active[14 + k] = 1'b0;
        end
        if (fault.valid && fault.job == 5'(14 + k)) begin
          faulted[k] = 1'b1;
          expect_true(fault.cause == 8'd14 && !fault.quarantine && fault.detail == 64'(20 + 4 * k),
                      $sformatf("watchdog fault of entry %0d", 14 + k));
        end
      end
      tick();
    end
    expect_true(expired[0] == 11 && expired[1] == 25 && expired[2] == 29,
                $sformatf("every waiting job expires at its budget (%0d, %0d, %0d)", expired[0],
                          expired[1], expired[2]));
    expect_true(faulted[0] && faulted[1] && faulted[2], "every waiting job retires FAULT");
    ticks(4);
    drain_records();
    end_scenario();
  endtask

  // The last B response of a job never comes. Its steps are done and the
  // command processor keeps it active, so the watchdog expires, and the
  // drain timeout retires it FAULT with its entry quarantined while another
  // entry starts and closes.
  task automatic scen_b_withheld();
    int waited;
    int t0;
    begin_scenario("withheld B response: watchdog, drain timeout and quarantine");
    set_regs(2, 1000, 60);
    start_job(20, 3, 40);
    tick();
    active[20]          = 1'b1;
    busy[ExecStore][20] = 1'b1;
    ticks(10);
    progress[20] = 1'b1;
    tick();
    t0 = int'(cycle);
    while (!mask[20] && (int'(cycle) - t0) < 100) tick();
    expect_true(mask[20] && (int'(cycle) - t0) == 41, "watchdog expires while the B is withheld");
    active[20] = 1'b0;
    start_job(21, 0, 0);
    tick();
    active[21] = 1'b1;
    t0         = int'(cycle);
    wait_outcome(20, 1'b1, 200, waited);
    expect_true(fault.valid && fault.quarantine && fault.cause == 8'd16 && fault.unit == 4'd9 &&
                fault.detail == 64'd14, "drain timeout fault names the watchdog");
    expect_true(!retry.valid, "no retry of a job whose writes are outstanding");
    tick();
    active[21] = 1'b0;
    close_job(21, 0);
    tick();
    expect_true(crsp.valid && crsp.ok && crsp.job == 5'd21, "another entry closes meanwhile");
    ticks(100);
    expect_true(mask[20], "entry stays quarantined while the B is outstanding");
    busy[ExecStore][20] = 1'b0;
    ticks(2);
    expect_true(!mask[20], "quarantine ends with the B response");
    ticks(3);
    expect_true(status.fault_head.cause == 8'd16 && status.fault_head.detail == 64'd14 &&
                status.fault_head.job_tag == 32'hbeef_0014, "fault record of the withheld B");
    drain_records();
    end_scenario();
  endtask

  // more records than the queue holds, and records raised together
  task automatic scen_overflow();
    logic found_queue_err;
    begin_scenario("fault queue overflow");
    drain_records();
    ticks(4);
    for (int i = 0; i < 40; i++) begin
      loose_event(ErrSpad, 19, 0, 32'h1000 + i);
      tick();
    end
    ticks(4);
    expect_true(status.fault_count == 6'd32, "queue full");
    expect_true(status.fault_overflow == 16'd8, "eight dropped");
    expect_true(
      status.fault_head.detail == 64'h1000 && !status.fault_head.has_job &&
                status.fault_head.unit == 4'(UnitSpad),
      "oldest record at the head");
    // pop and push in one cycle while full: the push is dropped
    loose_event(ErrSpad, 19, 0, 32'h2000);
    tick();
    pop = 1'b1;
    tick();
    ticks(4);
    expect_true(status.fault_count == 6'd31 && status.fault_overflow == 16'd9,
                "push meeting a full queue is dropped");
    drain_records();
    ticks(2);
    // every source without a job in one cycle, queue errors among them
    loose_event(ErrCmd, 13, 6, 32'h0000_0123);
    loose_event(ErrSpad, 19, 0, 32'h4444);
    loose_event(ErrCpl, 21, 5, 32'h0000_0456);
    tick();
    ticks(8);
    expect_true(status.fault_count == 6'd3 && status.fault_overflow == 16'd9,
                "simultaneous records all kept");
    found_queue_err = 1'b0;
    for (int i = 0; i < 3; i++) begin
      if (status.fault_head.cause == 8'd13 && status.fault_head.queue == 4'd6 &&
          status.fault_head.ring_index == 16'h0123 && status.fault_head.unit == 4'd1) begin
        found_queue_err = 1'b1;
      end
      pop = 1'b1;
      tick();
      tick();
    end
    expect_true(found_queue_err, "queue error record");
    // every source again in the next cycle
    loose_event(ErrCmd, 22, 2, 32'h0000_0077);
    loose_event(ErrSpad, 19, 0, 32'h0000_0079);
    loose_event(ErrCpl, 21, 3, 32'h0000_0078);
    tick();
    loose_event(ErrCmd, 22, 2, 32'h0000_0080);
    loose_event(ErrSpad, 19, 0, 32'h0000_0082);
    loose_event(ErrCpl, 21, 3, 32'h0000_0081);
    tick();
    ticks(8);
    expect_true(status.fault_count == 6'd6 && status.fault_overflow == 16'd9,
                "records of consecutive cycles all kept");
    drain_records();
    end_scenario();
  endtask

  // Records without a job raised on every cycle while job records of a
  // burst of faults and the other source enter beside them. None waits, so
  // each arrives in order and nothing is dropped short of a full queue.
  task automatic scen_record_burst();
    fault_rec_t got;
    int         jobs;
    int         waited;
    int         next_cmd;
    int         next_spad;
    int         next_cpl;
    int         seen_jobs;
    int         seen_cmd;
    int         seen_spad;
    int         seen_cpl;
    bit         in_order;
    begin_scenario("records of every cycle beside job records");
    do_reset();
    set_regs(0, 1000, 100);
    ticks(2);
    jobs = 6;
    for (int j = 0; j < jobs; j++) begin
      start_job(j, 1, 0);
      tick();
    end
    for (int j = 0; j < jobs; j++) begin
      job_event(ErrNtt, j, 1, 2, 3, j);
      tick();
    end

    // the faults retire one per cycle once the entries drain
    for (int i = 0; i < 14; i++) begin
      loose_event(ErrCmd, 13, i % NumQueues, 32'h0000_0500 + i);
      if (i % 3 != 1) loose_event(ErrSpad, 19, 0, 32'h0000_0600 + i);
      if (i % 5 == 0) loose_event(ErrCpl, 21, i % NumQueues, 32'h0000_0700 + i);
      tick();
    end
    ticks(8);
    expect_true(status.fault_overflow == 16'd0, "no record dropped");
    expect_true(32'(status.fault_count) == 32'(jobs) + 14 + 9 + 3,
                $sformatf("records held: %0d", status.fault_count));

    // each source in its own order, queue errors carry their queue
    in_order  = 1'b1;
    next_cmd  = 0;
    next_spad = 0;
    next_cpl  = 0;
    seen_jobs = 0;
    seen_cmd  = 0;
    seen_spad = 0;
    seen_cpl  = 0;
    waited    = 0;
    while ((status.fault_count != 0) && (waited < 200)) begin
      got = status.fault_head;
      if (got.has_job) begin
        seen_jobs++;
      end else if (got.cause == 8'd13) begin
        in_order &= (got.unit == 4'(UnitCmd)) && (got.detail == 64'(32'h0000_0500 + next_cmd)) &&
                    (got.queue == 4'(next_cmd % NumQueues));
        next_cmd++;
        seen_cmd++;
      end else if (got.cause == 8'd21) begin
        in_order &= (got.unit == 4'(UnitCmd)) && (got.detail == 64'(32'h0000_0700 + next_cpl)) &&
                    (got.queue == 4'(next_cpl % NumQueues));
        next_cpl += 5;
        seen_cpl++;
      end else begin
        while (next_spad % 3 == 1) next_spad++;
        in_order &= (got.detail == 64'(32'h0000_0600 + next_spad));
        next_spad++;
        seen_spad++;
      end
      pop = 1'b1;
      tick();
      tick();
      waited++;
    end
    expect_true(in_order, "records of each source in order");
    expect_true(seen_jobs == jobs && seen_cmd == 14 && seen_spad == 9 && seen_cpl == 3,
                $sformatf("records seen: %0d job, %0d descriptor, %0d scrub, %0d completion",
                          seen_jobs, seen_cmd, seen_spad, seen_cpl));
    end_scenario();
  endtask

  // Records of the edge scenario, in queue order. Each record enters the
  // queue in the cycle after its event, and FAULT_COUNT and the head must
  // show every push, pop and drop in the cycle right after its edge.
  fault_rec_t edge_queue[$];

  function automatic fault_rec_t spad_record(input int detail);
    fault_rec_t rec;
    rec        = '0;
    rec.cause  = 8'd19;
    rec.unit   = 4'(UnitSpad);
    rec.detail = 64'(detail);
    return rec;
  endfunction

  task automatic expect_queue(input string what);
    fault_rec_t head;
    int         size;
    string      got;
    string      want;
    logic       same;
    size = edge_queue.size();
    head = (size != 0) ? edge_queue[0] : '0;
    got  = $sformatf("%0d, %0h", status.fault_count, status.fault_head.detail);
    want = $sformatf("%0d, %0h", size, head.detail);
    same = (status.fault_count == 6'(size)) && (status.fault_head == head);
    expect_true(same, {what, ": count and head ", got, ", expected ", want});
  endtask

  task automatic expect_dropped(input string what, input int dropped);
    expect_true(int'(status.fault_overflow) == dropped,
                $sformatf("%s: dropped %0d, expected %0d", what, status.fault_overflow, dropped));
  endtask

  task automatic scen_queue_edge();
    int ovf0;
    int fill;
    begin_scenario("record queue shown in the cycle after each push, pop and drop");
    do_reset();
    ticks(2);
    edge_queue.delete();
    expect_queue("empty after reset");

    // single push
    loose_event(ErrSpad, 19, 0, 32'h100);
    tick();
    expect_queue("push cycle shows the old count");
    tick();
    edge_queue.push_back(spad_record(32'h100));
    expect_queue("one push");

    // two more pushes on consecutive edges
    loose_event(ErrSpad, 19, 0, 32'h101);
    tick();
    loose_event(ErrSpad, 19, 0, 32'h102);
    tick();
    edge_queue.push_back(spad_record(32'h101));
    expect_queue("second push");
    tick();
    edge_queue.push_back(spad_record(32'h102));
    expect_queue("third push");

    // pops from three and two records back to back, then from one
    pop = 1'b1;
    tick();
    void'(edge_queue.pop_front());
    expect_queue("pop with three records");
    pop = 1'b1;
    tick();
    void'(edge_queue.pop_front());
    expect_queue("pop with two records");
    tick();
    expect_queue("no pop");
    pop = 1'b1;
    tick();
    void'(edge_queue.pop_front());
    expect_queue("pop with one record");
    pop = 1'b1;
    tick();
    expect_queue("pop of the empty queue");

    // push and pop in one cycle with none, one and two records queued
    loose_event(ErrSpad, 19, 0, 32'h200);
    tick();
    pop = 1'b1;
    tick();
    edge_queue.push_back(spad_record(32'h200));
    expect_queue("push and pop with no record");
    loose_event(ErrSpad, 19, 0, 32'h201);
    tick();
    pop = 1'b1;
    tick();
    void'(edge_queue.pop_front());
    edge_queue.push_back(spad_record(32'h201));
    expect_queue("push and pop with one record");
    loose_event(ErrSpad, 19, 0, 32'h202);
    tick();
    loose_event(ErrSpad, 19, 0, 32'h203);
    tick();
    edge_queue.push_back(spad_record(32'h202));
    expect_queue("push");
    pop = 1'b1;
    tick();
    void'(edge_queue.pop_front());
    edge_queue.push_back(spad_record(32'h203));
    expect_queue("push and pop with two records");

    // fill the queue, one push per edge
    fill = LogDepth - edge_queue.size();
    for (int i = 0; i <= fill; i++) begin
      if (i < fill) loose_event(ErrSpad, 19, 0, 32'h300 + i);
      tick();
      if (i > 0) begin
        edge_queue.push_back(spad_record(32'h300 + i - 1));
        expect_queue($sformatf("push to %0d records", edge_queue.size()));
      end
    end

    // drops when full, alone and with a pop
    ovf0 = int'(status.fault_overflow);
    loose_event(ErrSpad, 19, 0, 32'h400);
    tick();
    expect_dropped("drop cycle shows the old count", ovf0);
    tick();
    expect_queue("drop when full");
    expect_dropped("drop when full", ovf0 + 1);
    loose_event(ErrSpad, 19, 0, 32'h401);
    tick();
    pop = 1'b1;
    tick();
    void'(edge_queue.pop_front());
    expect_queue("drop with a pop when full");
    expect_dropped("drop with a pop when full", ovf0 + 2);
    ticks(3);
    expect_dropped("both drops counted once", ovf0 + 2);

    // empty the queue with a pop on every edge
    while (edge_queue.size() != 0) begin
      pop = 1'b1;
      tick();
      void'(edge_queue.pop_front());
      expect_queue($sformatf("pop down to %0d records", edge_queue.size()));
    end
    ticks(2);
    expect_queue("empty at the end");
    end_scenario();
  endtask

  // counters, saturation of the inputs, clears on the same cycle
  task automatic scen_counters();
    begin_scenario("counters and clears");
    clr = '1;
    tick();
    ticks(3);
    ecc = '{8'd0, 8'd3, 8'd200, 8'd1};
    tick();
    ecc = '{8'd0, 8'd255, 8'd255, 8'd255};
    tick();
    // stale double errors still count
    job_event(ErrSpad, 30, 0, 6);
    loose_event(ErrCmd, 20, 0, 0);
    job_event(ErrNtt, 29, 3, 7);
    tick();
    ticks(4);
    expect_true(status.ecc_corr == 32'd969, "ecc corrected sum");
    expect_true(status.ecc_uncorr == 32'd3, "uncorrected errors");
    // an increment in the clear cycle gives zero
    ecc          = '{8'd0, 8'd5, 8'd0, 8'd0};
    clr.ecc_corr = 1'b1;
    job_event(ErrSpad, 30, 0, 6);
    clr.ecc_uncorr = 1'b1;
    tick();
    ticks(4);
    expect_true(status.ecc_corr == 32'd0 && status.ecc_uncorr == 32'd0, "clear wins");
    // increments in flight before the clear are dropped too
    ecc = '{8'd0, 8'd9, 8'd0, 8'd0};
    tick();
    clr.ecc_corr = 1'b1;
    tick();
    ecc = '{8'd0, 8'd1, 8'd0, 8'd0};
    tick();
    ticks(4);
    expect_true(status.ecc_corr == 32'd1, "counts only after the clear");
    drain_records();
    end_scenario();
  endtask

  // events from every source for different jobs in one cycle, and a flood
  task automatic scen_parallel();
    logic [NumJobs-1:0] want;
    logic [NumJobs-1:0] retried;
    logic [       31:0] err0;
    begin_scenario("simultaneous events for several jobs");
    set_regs(1, 1000, 300);
    for (int j = 16; j < 24; j++) begin
      start_job(j, 0, 0);
      tick();
    end
    want = '0;
    // the completion port raises no job errors
    for (int s = 0; s < NumErrSrc; s++) begin
      if (s != ErrCpl) begin
        job_event(s, 16 + s, 0, 1 + s);
        want[16+s] = 1'b1;
      end
    end
    err0 = status.job_err;
    tick();
    expect_true((mask & want) == want, "every job aborted one cycle after its event");
    retried = '0;
    for (int i = 0; i < 15; i++) begin
      if (retry.valid) begin
        expect_true(!retried[retry.job], "one retry per job");
        retried[retry.job] = 1'b1;
      end
      tick();
    end
    expect_true(retried == want, "retry of every job, one per cycle");
    expect_true(status.job_err == err0 + 32'd8, "eight aborts counted");
    for (int j = 16; j < 24; j++) begin
      start_job(j, 1, 0);
      tick();
    end
    // source 1 reports on every cycle for job 24 while job 25 gets one error
    start_job(24, 0, 0);
    tick();
    start_job(25, 0, 0);
    tick();
    for (int i = 0; i < 20; i++) begin
      job_event(ErrLoad, 24, 0, 9);
      if (i == 10) job_event(ErrBcu, 25, 0, 1);
      tick();
      if (i == 10) expect_true(mask[25], "second job aborted despite the flood");
    end
    ticks(10);
    for (int j = 16; j < 24; j++) begin
      close_job(j, 1);
      tick();
      expect_true(crsp.valid && crsp.ok, "restarted jobs close OK");
    end
    // the two aborted jobs retry, restart and close
    for (int j = 24; j < 26; j++) begin
      while (!retry_announced(j)) tick();
      start_job(j, 1, 0);
      tick();
      close_job(j, 1);
      tick();
      expect_true(crsp.valid && crsp.ok, "flooded and flooding jobs close OK");
    end
    ticks(4);
    drain_records();
    end_scenario();
  endtask

  // close handshake against errors in and after the request cycle
  task automatic scen_close();
    begin_scenario("close against errors");
    set_regs(0, 1000, 100);
    start_job(1, 0, 0);
    tick();
    start_job(2, 0, 0);
    tick();
    start_job(6, 0, 0);
    tick();
    close_job(1, 0);
    job_event(ErrStore, 1, 0, 10);
    tick();
    expect_true(crsp.valid && !crsp.ok && crsp.job == 5'd1 && mask[1], "error in the close cycle");
    close_job(2, 0);
    tick();
    expect_true(crsp.valid && crsp.ok && crsp.job == 5'd2, "clean close");
    job_event(ErrStore, 2, 0, 10);
    job_event(ErrLoad, 6, 0, 8);
    tick();
    expect_true(!mask[2] && mask[6], "event after close is stale");
    close_job(6, 0);
    tick();
    expect_true(crsp.valid && !crsp.ok, "close of an aborted attempt");
    ticks(10);
    drain_records();
    end_scenario();
  endtask

  // reset in mid-traffic, then inputs in the first cycle after it
  task automatic scen_reset();
    begin_scenario("reset in traffic and first cycle after");
    set_regs(2, 50, 30);
    for (int j = 0; j < 6; j++) begin
      start_job(j, 0, 20);
      tick();
      active[j]        = 1'b1;
      busy[ExecNtt][j] = 1'b1;
    end
    job_event(ErrNtt, 2, 0, 1);
    loose_event(ErrSpad, 19, 0, 32'h77);
    tick();
    ticks(3);
    // asynchronous assertion between edges
    #2;
    rst_n = 1'b0;
    #1;
    expect_true(
      mask == '0 && !crsp.valid && !retry.valid && !fault.valid && status.fault_count == '0,
      "outputs cleared by the reset");
    do_reset();
    // first cycle out of reset: a job start and a record without a job
    start_job(4, 0, 0);
    loose_event(ErrCmd, 22, 3, 32'h0000_0010);
    tick();
    job_event(ErrLoad, 4, 0, 9);
    tick();
    expect_true(mask[4], "abort right after reset");
    ticks(6);
    expect_true(status.fault_count >= 6'd1 && status.fault_head.cause == 8'd22,
                "record raised in the first cycle kept");
    ticks(10);
    drain_records();
    end_scenario();
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  int                 drain_left  [NumJobs];
  int                 restart_wait[NumJobs];
  logic [NumJobs-1:0] was_masked;

  bit                 pop_asleep;

  task automatic random_cycle();
    int r;

    // command processor: starts and restarts
    r = $urandom_range(0, 99);
    if (r < 12) begin
      automatic int   j = $urandom_range(0, NumJobs - 1);
      automatic logic busy_j = 1'b0;
      for (int u = 0; u < NumExec; u++) busy_j |= busy[u][j];
      if (m[j].st == MIdle && !busy_j && !(m_seq.valid && (32'(m_seq.job) == j))) begin
        start_job(j, $urandom_range(0, 3), ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(3, 60));
      end
    end
    if (!start.valid) begin
      for (int j = 0; j < NumJobs; j++) begin
        if (retry_announced(j) && !start.valid) begin
          if (restart_wait[j] == 0) begin
            start_job(j, int'(m[j].attempt) + 1, $urandom_range(0, 40));
          end else begin
            restart_wait[j]--;
          end
        end
      end
    end

    // unit activity, drained once masked
    for (int j = 0; j < NumJobs; j++) begin
      if (mask[j] && !was_masked[j]) begin
        drain_left[j] = ($urandom_range(0, 3) == 0) ? $urandom_range(20, 90) :
          $urandom_range(0, 12);
        restart_wait[j] = $urandom_range(0, 6);
      end
      was_masked[j] = mask[j];
      if (m[j].st == MRun && !mask[j]) begin
        if ($urandom_range(0, 9) == 0) active[j] = ~active[j];
        progress[j]  = active[j] && ($urandom_range(0, 11) == 0);
        refused[j]   = active[j] && ($urandom_range(0, 3) == 0);
        turn_wait[j] = active[j] && ($urandom_range(0, 5) == 0);
        if ($urandom_range(0, 7) == 0) begin
          automatic int u = $urandom_range(0, NumExec - 1);
          busy[u][j] = ~busy[u][j];
        end
      end else if (mask[j]) begin
        active[j] = 1'b0;
        if (drain_left[j] > 0) begin
          drain_left[j]--;
        end else begin
          for (int u = 0; u < NumExec; u++) busy[u][j] = 1'b0;
        end
      end else begin
        active[j] = 1'b0;
        for (int u = 0; u < NumExec; u++) busy[u][j] = 1'b0;
      end
    end

    // errors
    for (int s = 0; s < NumErrSrc; s++) begin
      r = $urandom_range(0, 199);
      if (r < 3) begin
        automatic int j = $urandom_range(0, NumJobs - 1);
        job_event(s, j, int'(m[j].attempt), $urandom_range(1, 22), $urandom_range(0, 15),
                  $urandom_range(0, 127));
      end else if (r < 5) begin
        job_event(s, $urandom_range(0, NumJobs - 1), $urandom_range(0, 15), $urandom_range(1, 22));
      end else if ((r < 6) && ErrNoJobSrc[s]) begin
        loose_event(s, ($urandom_range(0, 1) != 0) ? 19 : 21, $urandom_range(0, 15), $urandom());
      end
    end
    for (int e = 0; e < NumEccSrc; e++) begin
      if ($urandom_range(0, 19) == 0) ecc[e] = 8'($urandom_range(1, 255));
    end

    // close requests for running attempts
    if ($urandom_range(0, 5) == 0) begin
      automatic int j = $urandom_range(0, NumJobs - 1);
      if (m[j].st == MRun) close_job(j, int'(m[j].attempt));
    end

    // software
    if ($urandom_range(0, 2999) == 0) pop_asleep = !pop_asleep;
    pop = !pop_asleep && ($urandom_range(0, 9) == 0);
    if ($urandom_range(0, 499) == 0) clr = ctr_clear_t'($urandom_range(1, 15));
    if ($urandom_range(0, 1999) == 0) begin
      set_regs($urandom_range(0, 4), $urandom_range(0, 40), $urandom_range(0, 60));
    end
  endtask

  // outcomes seen in random traffic
  bit cov_on;
  int cov_retry;
  int cov_fault;
  int cov_quarantine;
  int cov_wdog;
  int cov_close_ok;
  int cov_close_bad;
  int cov_multi_abort;
  int cov_overflow;
  int cov_full;

  always @(negedge clk) begin
    if (cov_on && rst_n) begin
      cov_retry += int'(retry.valid);
      cov_fault += int'(fault.valid && !fault.quarantine);
      cov_quarantine += int'(fault.valid && fault.quarantine);
      cov_wdog += int'(fault.valid && (fault.cause == 8'd14));
      cov_close_ok += int'(crsp.valid && crsp.ok);
      cov_close_bad += int'(crsp.valid && !crsp.ok);
      cov_multi_abort += int'($countones(last_new_err) > 1);
      cov_full += int'(status.fault_count == 6'd32);
    end
  end

  // from a fresh reset, whatever the scenario before left
  task automatic scen_random(input int n, input int resets);
    do_reset();
    begin_scenario($sformatf("random traffic, %0d cycles", n));
    cov_on = 1'b1;
    set_regs(2, 30, 40);
    was_masked = '0;
    for (int j = 0; j < NumJobs; j++) begin
      drain_left[j]   = 0;
      restart_wait[j] = 0;
    end
    for (int i = 0; i < n; i++) begin
      random_cycle();
      tick();
      if ((resets != 0) && (i % (n / (resets + 1)) == (n / (resets + 1)) - 1)) begin
        cov_overflow += int'(status.fault_overflow);
        do_reset();
        was_masked = '0;
      end
    end
    cov_overflow += int'(status.fault_overflow);
    cov_on = 1'b0;
    $display("random: %0d retries, %0d faults, %0d quarantined, %0d watchdog faults", cov_retry,
             cov_fault, cov_quarantine, cov_wdog);
    $display("random: %0d closes OK, %0d refused, %0d cycles with several aborts", cov_close_ok,
             cov_close_bad, cov_multi_abort);
    $display("random: %0d cycles with a full record queue, %0d records dropped", cov_full,
             cov_overflow);
    expect_true(cov_retry > 100 && cov_fault > 50 && cov_quarantine > 10 && cov_wdog > 10,
                "every outcome reached");
    expect_true(cov_close_ok > 100 && cov_close_bad > 0 && cov_multi_abort > 10,
                "closes and simultaneous aborts reached");
    expect_true(cov_full > 0 && cov_overflow > 0, "full record queue reached");
    end_scenario();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int unsigned seed;

  initial begin
    seed = RandSeed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    passed = 0;
    failed = 0;
    cycle  = 0;
    set_regs(2, 1000, 100);
    do_reset();

    if (selected("first_error")) scen_first_error();
    if (selected("stale")) scen_stale();
    if (selected("retry_limit")) scen_retry_limit();
    if (selected("drain_timeout")) scen_drain_timeout();
    if (selected("watchdog")) scen_watchdog();
    if (selected("turn_wait")) scen_turn_wait();
    if (selected("b_withheld")) scen_b_withheld();
    if (selected("overflow")) scen_overflow();
    if (selected("queue_edge")) scen_queue_edge();
    if (selected("record_burst")) scen_record_burst();
    if (selected("counters")) scen_counters();
    if (selected("parallel")) scen_parallel();
    if (selected("close")) scen_close();
    if (selected("reset")) scen_reset();
    if (selected("random")) scen_random(RandCycles, 3);
    end_tests();

    $display("%0d cycles, %0d compares, %0d mismatches", cycle, checks, errors);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "integrity unit test failed");
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (MaxCycles) @(posedge clk);
    close_test(1);
    $display("0 passed, 1 failed");
    $fatal(1, "testbench timed out");
  end

endmodule
