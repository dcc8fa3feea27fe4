// =============================================================================
// vz_cmd_fetch.sv : descriptor fetch slots, checksum and refetch
// =============================================================================

module vz_cmd_fetch
  import vz_pkg::*;
  import vz_cmd_pkg::*;
#(
  parameter vz_cfg_t            Cfg         = VzDefaultCfg,
  parameter logic [NumExec-1:0] UnitPresent = '1
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,

  // queue registers
  input  queue_regs_t [NumQueues-1:0]              queue_i,
  input  logic        [RetryW-1:0]                 retry_limit_i,
  input  logic                                     spad_clear_done_i,

  // job table
  input  logic        [NumJobs-1:0]                free_i,
  input  logic        [NumJobs-1:0]                refetch_pend_i,
  input  logic        [NumJobs-1:0][QueueW-1:0]    ent_queue_i,
  input  logic        [NumJobs-1:0][RingPtrW-1:0]  ent_ring_i,
  input  logic        [NumQueues-1:0][JobCntW-1:0] queue_jobs_i,
  input  logic        [JobCntW-1:0]                jobs_used_i,
  output fetch_alloc_t                             alloc_o,
  output job_ev_t                                  refetch_o,
  output fetch_done_t                              done_o,
  output job_ev_t                                  stuck_o,
  output step_info_wr_t                            info_wr_o,
  output queue_stop_t                              stop_o,
  output err_event_t                               err_o,

  // load engine
  output desc_req_t                                desc_req_o,
  input  logic                                     desc_req_ready_i,
  input  desc_beat_t                               desc_beat_i,

  // step buffer writes
  output logic                                     sb_wr_en_o,
  output logic        [SbAddrW-1:0]                sb_wr_addr_o,
  output logic        [AxiDataW-1:0]               sb_wr_data_o,

  // modulus table view
  input  logic        [NumModuli-1:0][NumLogN-1:0] logn_ok_i
);

  // verilog_format: off
  localparam int unsigned LastBeat = BurstBeats - 1;
  localparam int unsigned CkWord   = 15;
  // verilog_format: on

  // ===========================================================================
  // Fetch slots
  // ===========================================================================

  typedef enum logic [1:0] {
    SlotIdle  = 2'd0,
    SlotBeats = 2'd1,
    SlotRetry = 2'd2
  } slot_state_e;

  slot_state_e [NumFetchSlots-1:0]                 slot_state_q;
  logic        [NumFetchSlots-1:0][JobW-1:0]       slot_job_q;
  logic        [NumFetchSlots-1:0][QueueW-1:0]     slot_queue_q;
  logic        [NumFetchSlots-1:0][RingPtrW-1:0]   slot_ring_q;
  logic        [NumFetchSlots-1:0][RetryW-1:0]     slot_tries_q;
  logic        [NumFetchSlots-1:0][BeatW-1:0]      slot_beat_q;
  logic        [NumFetchSlots-1:0][WordW-1:0]      slot_sum_q;
  logic        [NumFetchSlots-1:0][WordW-1:0]      slot_ck_q;
  logic        [NumFetchSlots-1:0]                 slot_err_q;
  logic        [NumFetchSlots-1:0][NumRules:1]     slot_fail_q;
  job_hdr_t    [NumFetchSlots-1:0]                 slot_hdr_q;

  // ===========================================================================
  // Issue, stage A: choose a retry, a refetch or a new descriptor
  // ===========================================================================

  typedef struct packed {
    logic                  valid;
    logic [FetchSlotW-1:0] slot;
  } issue_t;

  issue_t    issue_q;
  desc_req_t req_q;
  logic      pick_ok;

  assign pick_ok = !issue_q.valid && !req_q.valid;

  // free slot and pending retries
  logic [NumFetchSlots-1:0] slot_idle;
  logic [NumFetchSlots-1:0] slot_retry;
  logic                     any_idle;
  logic                     any_retry;
  logic [FetchSlotW-1:0]    idle_slot;
  logic [FetchSlotW-1:0]    retry_slot;

  always_comb begin
    idle_slot  = '0;
    retry_slot = '0;
    for (int s = NumFetchSlots - 1; s >= 0; s--) begin
      slot_idle[s]  = (slot_state_q[s] == SlotIdle);
      slot_retry[s] = (slot_state_q[s] == SlotRetry);
      if (slot_idle[s]) idle_slot = FetchSlotW'(s);
      if (slot_retry[s]) retry_slot = FetchSlotW'(s);
    end
  end

  assign any_idle  = |slot_idle;
  assign any_retry = |slot_retry;

  // queues that may fetch
  logic [NumQueues-1:0] queue_ok;
  logic [NumQueues-1:0] queue_new;
  logic [JobCntW-1:0]   free_cnt;
  logic [JobCntW-1:0]   none_cnt;

  always_comb begin
    none_cnt = '0;
    for (int q = 0; q < NumQueues; q++) begin
      none_cnt = none_cnt + JobCntW'(queue_jobs_i[q] == '0);
    end
  end

  assign free_cnt = JobCntW'(NumJobs) - jobs_used_i;

  // a queue already holding an entry leaves one for each queue holding none
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue_ok
    logic reserve_ok;
    assign reserve_ok   = (queue_jobs_i[q] == '0) ? (free_cnt != '0) : (free_cnt > none_cnt);
    assign queue_ok[q]  = queue_i[q].enable && !queue_i[q].stopped && spad_clear_done_i;
    assign queue_new[q] = queue_ok[q] && (queue_i[q].fetch_ptr != queue_i[q].dr_tail) &&
                          reserve_ok;
  end

  // round robin over queues
  logic [QueueW-1:0] rr_q;
  logic [QueueW-1:0] new_queue;
  logic              any_new;

  always_comb begin
    new_queue = '0;
    any_new   = 1'b0;
    for (int i = 0; i < NumQueues; i++) begin
      logic [QueueW-1:0] q;
      q = rr_q + QueueW'(i);
      if (!any_new && queue_new[q]) begin
        any_new   = 1'b1;
        new_queue = q;
      end
    end
  end

  // lowest free entry and lowest refetch candidate
  logic [NumJobs-1:0] refetch_ok;
  logic [JobW-1:0]    free_job;
  logic [JobW-1:0]    refetch_job;

  always_comb begin
    free_job    = '0;
    refetch_job = '0;
    for (int j = NumJobs - 1; j >= 0; j--) begin
      refetch_ok[j] = refetch_pend_i[j] && queue_ok[ent_queue_i[j]];
      if (free_i[j]) free_job = JobW'(j);
      if (refetch_ok[j]) refetch_job = JobW'(j);
    end
  end

  logic take_retry;
  logic take_refetch;
  logic take_new;

  assign take_retry   = pick_ok && any_retry;
  assign take_refetch = pick_ok && !any_retry && any_idle && (|refetch_ok);
  assign take_new     = pick_ok && !any_retry && any_idle && !(|refetch_ok) && any_new &&
                        (|free_i);

  // ===========================================================================
  // Issue, stage B: address and request
  // ===========================================================================

  logic [QueueW-1:0]     b_queue;
  logic [RingPtrW-1:0]   b_ring;
  logic [RingPtrW-1:0]   b_index;
  logic [AxiAddrW-1:0]   b_addr;

  assign b_queue = slot_queue_q[issue_q.slot];
  assign b_ring  = slot_ring_q[issue_q.slot];
  assign b_index = b_ring & ((RingPtrW'(1) << queue_i[b_queue].dr_size_log) - 1'b1);
  assign b_addr  = {queue_i[b_queue].dr_base + (AxiAddrW - 10)'(b_index), 10'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      req_q   <= '0;
      rr_q    <= '0;
    end else begin
      issue_q.valid <= 1'b0;
      if (take_retry) begin
        issue_q <= '{valid: 1'b1, slot: retry_slot};
      end else if (take_refetch || take_new) begin
        issue_q <= '{valid: 1'b1, slot: idle_slot};
      end
      if (take_new) begin
        rr_q <= new_queue + 1'b1;
      end

      if (req_q.valid && desc_req_ready_i) begin
        req_q.valid <= 1'b0;
      end
      if (issue_q.valid) begin
        req_q.valid <= 1'b1;
        req_q.slot  <= issue_q.slot;
        req_q.addr  <= b_addr;
      end
    end
  end

  assign desc_req_o = req_q;

  always_comb begin
    alloc_o       = '0;
    alloc_o.valid = take_new;
    alloc_o.job   = free_job;
    alloc_o.queue = new_queue;
    alloc_o.ring  = queue_i[new_queue].fetch_ptr;
  end

  always_comb begin
    refetch_o       = '0;
    refetch_o.valid = take_refetch;
    refetch_o.job   = refetch_job;
  end

  // ===========================================================================
  // Beat input register and step buffer write
  // ===========================================================================

  desc_beat_t beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q <= desc_beat_i;
    end
  end

  assign sb_wr_en_o   = beat_q.valid;
  assign sb_wr_addr_o = {slot_job_q[beat_q.slot], beat_q.beat};
  assign sb_wr_data_o = beat_q.data;

  // ===========================================================================
  // Checksum pipeline
  // ===========================================================================

  typedef struct packed {
    logic                  valid;
    logic [FetchSlotW-1:0] slot;
    logic [BeatW-1:0]      beat;
    logic                  err;
  } ck_tag_t;

  logic [BeatWords-1:0][WordW-1:0] terms;
  logic [3:0][WordW-1:0]           part_d;
  logic [3:0][WordW-1:0]           part_q;
  logic [WordW-1:0]                sum_d;
  logic [WordW-1:0]                sum_q;
  ck_tag_t                         c1_q;
  ck_tag_t                         c2_q;

  // word 15 of the header holds the checksum itself
  always_comb begin
    for (int k = 0; k < BeatWords; k++) begin
      terms[k] = vz_desc_term(beat_q.data[WordW*k+:WordW], {beat_q.beat, 4'(k)});
    end
    if (beat_q.beat == '0) begin
      terms[CkWord] = '0;
    end
    for (int g = 0; g < 4; g++) begin
      part_d[g] = (terms[4*g] + terms[4*g+1]) + (terms[4*g+2] + terms[4*g+3]);
    end
    sum_d = (part_q[0] + part_q[1]) + (part_q[2] + part_q[3]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_q <= '0;
      c2_q <= '0;
    end else begin
      c1_q <= '{valid: beat_q.valid, slot: beat_q.slot, beat: beat_q.beat, err: beat_q.err};
      c2_q <= c1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    part_q <= part_d;
    sum_q  <= sum_d;
  end

  // ===========================================================================
  // Validation pipeline
  // ===========================================================================

  logic                  v_valid;
  logic [FetchSlotW-1:0] v_slot;
  logic [BeatW-1:0]      v_beat;
  logic [NumRules:1]     v_fail;
  logic                  v_active;
  step_info_t            v_info;
  job_hdr_t              v_hdr;

  vz_cmd_valid #(
    .Cfg         (Cfg),
    .UnitPresent (UnitPresent)
  ) u_valid (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .beat_valid_i (beat_q.valid),
    .beat_slot_i  (beat_q.slot),
    .beat_idx_i   (beat_q.beat),
    .beat_data_i  (beat_q.data),
    .logn_ok_i    (logn_ok_i),
    .out_valid_o  (v_valid),
    .out_slot_o   (v_slot),
    .out_beat_o   (v_beat),
    .out_fail_o   (v_fail),
    .out_active_o (v_active),
    .out_info_o   (v_info),
    .out_hdr_o    (v_hdr)
  );

  // ===========================================================================
  // Descriptor outcome
  // ===========================================================================

  logic [FetchSlotW-1:0] ev_slot;
  logic                  ev_last;
  logic [WordW-1:0]      ev_total;
  logic                  ev_err;
  logic                  ev_ck_bad;
  logic [NumRules:1]     ev_fail;
  logic                  ev_bad;
  logic                  ev_retry;
  logic [RuleW-1:0]      ev_rule;

  assign ev_slot   = c2_q.slot;
  assign ev_last   = c2_q.valid && (c2_q.beat == BeatW'(LastBeat));
  assign ev_total  = slot_sum_q[ev_slot] + sum_q;
  assign ev_err    = slot_err_q[ev_slot] || c2_q.err;
  assign ev_ck_bad = (ev_total != slot_ck_q[ev_slot]);
  assign ev_fail   = slot_fail_q[ev_slot] | v_fail;
  assign ev_bad    = ev_err || ev_ck_bad;
  assign ev_retry  = ev_bad && (slot_tries_q[ev_slot] < retry_limit_i);

  // first failing rule
  always_comb begin
    ev_rule = '0;
    for (int r = NumRules; r >= 1; r--) begin
      if (ev_fail[r]) ev_rule = RuleW'(r);
    end
  end

  fetch_done_t   done_q;
  job_ev_t       stuck_q;
  queue_stop_t   stop_q;
  err_event_t    err_q;
  step_info_wr_t info_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q    <= '0;
      stuck_q   <= '0;
      stop_q    <= '0;
      err_q     <= '0;
      info_wr_q <= '0;
    end else begin
      done_q.valid    <= 1'b0;
      stuck_q.valid   <= 1'b0;
      stop_q.valid    <= 1'b0;
      err_q.valid     <= 1'b0;
      info_wr_q.valid <= 1'b0;

      if (v_valid && v_active) begin
        info_wr_q.valid <= 1'b1;
        info_wr_q.job   <= slot_job_q[v_slot];
        info_wr_q.step  <= v_beat - 1'b1;
        info_wr_q.info  <= v_info;
      end

      if (ev_last && !ev_bad) begin
        done_q.valid <= 1'b1;
        done_q.job   <= slot_job_q[ev_slot];
        done_q.rule  <= ev_rule;
        done_q.hdr   <= slot_hdr_q[ev_slot];
      end

      // refetches exhausted: the queue stops and the entry waits for CLEAR_STOP
      if (ev_last && ev_bad && !ev_retry) begin
        stuck_q.valid  <= 1'b1;
        stuck_q.job    <= slot_job_q[ev_slot];
        stop_q.valid   <= 1'b1;
        stop_q.queue   <= slot_queue_q[ev_slot];
        stop_q.cause   <= ev_err ? CauseDescRead : CauseDescChecksum;
        err_q          <= '0;
        err_q.valid    <= 1'b1;
        err_q.has_job  <= 1'b0;
        err_q.queue    <= slot_queue_q[ev_slot];
        err_q.cause    <= ev_err ? CauseDescRead : CauseDescChecksum;
        err_q.detail   <= 64'(slot_ring_q[ev_slot]);
      end
    end
  end

  assign done_o    = done_q;
  assign stuck_o   = stuck_q;
  assign stop_o    = stop_q;
  assign err_o     = err_q;
  assign info_wr_o = info_wr_q;

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic                  start_any;
  logic [FetchSlotW-1:0] start_slot;

  assign start_any  = take_retry || take_refetch || take_new;
  assign start_slot = take_retry ? retry_slot : idle_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q <= {NumFetchSlots{SlotIdle}};
      slot_job_q   <= '0;
      slot_queue_q <= '0;
      slot_ring_q  <= '0;
      slot_tries_q <= '0;
      slot_beat_q  <= '0;
      slot_sum_q   <= '0;
      slot_ck_q    <= '0;
      slot_err_q   <= '0;
      slot_fail_q  <= '0;
      slot_hdr_q   <= '0;
    end else begin
      // beat bookkeeping
      if (beat_q.valid) begin
        slot_beat_q[beat_q.slot] <= beat_q.beat + 1'b1;
        if (beat_q.beat == '0) begin
          slot_ck_q[beat_q.slot] <= beat_q.data[WordW*CkWord+:WordW];
        end
      end
      if (c2_q.valid) begin
        slot_sum_q[c2_q.slot]  <= slot_sum_q[c2_q.slot] + sum_q;
        slot_err_q[c2_q.slot]  <= slot_err_q[c2_q.slot] || c2_q.err;
        slot_fail_q[c2_q.slot] <= slot_fail_q[c2_q.slot] | v_fail;
      end
      if (v_valid && (v_beat == '0)) begin
        slot_hdr_q[v_slot] <= v_hdr;
      end

      // outcome
      if (ev_last) begin
        if (ev_retry) begin
          slot_state_q[ev_slot] <= SlotRetry;
          slot_tries_q[ev_slot] <= slot_tries_q[ev_slot] + 1'b1;
        end else begin
          slot_state_q[ev_slot] <= SlotIdle;
        end
      end

      // a new request starts with clean sums
      if (start_any) begin
        slot_state_q[start_slot] <= SlotBeats;
        slot_beat_q[start_slot]  <= '0;
        slot_sum_q[start_slot]   <= '0;
        slot_err_q[start_slot]   <= 1'b0;
        slot_fail_q[start_slot]  <= '0;
      end
      if (take_refetch) begin
        slot_job_q[start_slot]   <= refetch_job;
        slot_queue_q[start_slot] <= ent_queue_i[refetch_job];
        slot_ring_q[start_slot]  <= ent_ring_i[refetch_job];
        slot_tries_q[start_slot] <= '0;
      end
      if (take_new) begin
        slot_job_q[start_slot]   <= free_job;
        slot_queue_q[start_slot] <= new_queue;
        slot_ring_q[start_slot]  <= queue_i[new_queue].fetch_ptr;
        slot_tries_q[start_slot] <= '0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_req_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_req_o.valid && !desc_req_ready_i |=> desc_req_o.valid && $stable(desc_req_o));

  a_beat_slot_busy: assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_beat_i.valid |-> (slot_state_q[desc_beat_i.slot] == SlotBeats));

  a_beat_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_q.valid |-> (beat_q.beat == slot_beat_q[beat_q.slot]));

  a_pipe_aligned: assert property (@(posedge clk_i) disable iff (!rst_ni)
    c2_q.valid == v_valid && (!v_valid || (c2_q.slot == v_slot && c2_q.beat == v_beat)));

  a_issue_one: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({take_retry, take_refetch, take_new}));

  a_new_entry_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_new |-> free_i[free_job]);

  a_slot_not_reused: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take_refetch || take_new) |-> (slot_state_q[idle_slot] == SlotIdle));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
