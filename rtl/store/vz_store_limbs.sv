// =============================================================================
// vz_store_limbs.sv : per-limb write tracking and in-order limb reports
// =============================================================================

module vz_store_limbs
  import vz_pkg::*;
  import vz_store_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // issue stage
  output logic                         free_o,
  output logic [EntW-1:0]              free_idx_o,
  input  st_alloc_t                    alloc_i,
  input  logic                         inc_valid_i,
  input  logic [EntW-1:0]              inc_ent_i,
  input  st_close_t                    close_i,
  input  logic [JobW-1:0]              query_job_i,
  input  logic [AttemptW-1:0]          query_attempt_i,
  output logic                         older_o,

  // write responses and poisoned reads
  input  st_bdone_t [AxiPorts-1:0]     bdone_i,
  input  st_poison_t [AxiPorts-1:0]    poison_i,

  // job state
  input  logic [NumJobs-1:0]           abort_i,
  input  logic [NumJobs-1:0][AttemptW-1:0] attempt_i,
  output logic [NumJobs-1:0]           stale_o,
  output logic [NumJobs-1:0]           busy_o,

  // limb finished, and error candidates (write responses, then poisoned
  // beats, one per port each)
  output step_tag_t                    limb_o,
  output st_err_t [2*AxiPorts-1:0]     err_o
);

  localparam int unsigned DecW = $clog2(AxiPorts + 1);

  logic [NumEnt-1:0]                  valid_q;
  logic [NumEnt-1:0][JobW-1:0]        job_q;
  logic [NumEnt-1:0][AttemptW-1:0]    attempt_q;
  logic [NumEnt-1:0][StepW-1:0]       step_q;
  logic [NumEnt-1:0][LimbW-1:0]       limb_q;
  logic [NumEnt-1:0][LimbCntW-1:0]    count_q;
  logic [NumEnt-1:0]                  closed_q;
  logic [NumEnt-1:0]                  err_q;
  logic [NumEnt-1:0]                  head_q;
  logic [NumEnt-1:0]                  has_next_q;
  logic [NumEnt-1:0][EntW-1:0]        next_q;

  // ===========================================================================
  // Events per entry
  // ===========================================================================

  logic [NumEnt-1:0][DecW-1:0] dec;
  logic [NumEnt-1:0]           err_set;
  logic [NumEnt-1:0]           err_eff;
  logic [AxiPorts-1:0]         b_err;

  // A failed limb fails its job attempt, so no later limb of the attempt is
  // reported from any step, whether or not it was linked behind the failure.
  logic [NumJobs-1:0]                job_err_q;
  logic [NumJobs-1:0][AttemptW-1:0]  job_err_att_q;
  logic [NumJobs-1:0]                abort_q;

  always_comb begin
    dec     = '0;
    err_set = '0;
    for (int p = 0; p < AxiPorts; p++) begin
      b_err[p] = bdone_i[p].valid && (bdone_i[p].kind != KindCpl) &&
                 (bdone_i[p].resp != AxiRespOkay);
      if (bdone_i[p].valid && (bdone_i[p].kind != KindCpl)) begin
        dec[bdone_i[p].ent] = dec[bdone_i[p].ent] + 1'b1;
      end
      if (b_err[p]) begin
        err_set[bdone_i[p].ent] = 1'b1;
      end
    end
    for (int p = 0; p < AxiPorts; p++) begin
      if (poison_i[p].valid) begin
        err_set[poison_i[p].ent] = 1'b1;
      end
    end
    if (close_i.valid && close_i.err) begin
      err_set[close_i.ent] = 1'b1;
    end
    for (int e = 0; e < NumEnt; e++) begin
      err_eff[e] = err_q[e] || abort_i[job_q[e]] ||
                   (job_err_q[job_q[e]] && (job_err_att_q[job_q[e]] == attempt_q[e]));
    end
  end

  // ===========================================================================
  // Retirement, oldest limb of a step first
  // ===========================================================================

  logic [NumEnt-1:0] retire_ok;
  logic [EntW-1:0]   retire_idx;
  logic              retire;
  logic [EntW-1:0]   retire_next;
  logic              linked;
  logic              link_err;

  always_comb begin
    retire_idx = '0;
    retire     = 1'b0;
    for (int e = NumEnt - 1; e >= 0; e--) begin
      retire_ok[e] = valid_q[e] && closed_q[e] && head_q[e] && (count_q[e] == '0);
      if (retire_ok[e]) begin
        retire_idx = EntW'(e);
        retire     = 1'b1;
      end
    end
  end

  assign retire_next = next_q[retire_idx];

  // Entries are shared by every step, so the previous limb's entry is linked
  // only while it still holds that limb. err_q is kept after retirement so
  // that a limb allocated later still inherits it.
  logic same_prev;

  assign same_prev = (job_q[alloc_i.prev] == alloc_i.job) &&
                     (attempt_q[alloc_i.prev] == alloc_i.attempt) &&
                     (step_q[alloc_i.prev] == alloc_i.step) &&
                     (limb_q[alloc_i.prev] + 1'b1 == alloc_i.limb);
  assign linked   = alloc_i.link && valid_q[alloc_i.prev] && same_prev &&
                    !(retire && (retire_idx == alloc_i.prev));
  assign link_err = alloc_i.link && !linked && same_prev && err_eff[alloc_i.prev];

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      job_q      <= '0;
      attempt_q  <= '0;
      step_q     <= '0;
      limb_q     <= '0;
      count_q    <= '0;
      closed_q   <= '0;
      err_q      <= '0;
      head_q     <= '0;
      has_next_q <= '0;
      next_q     <= '0;
      limb_o     <= '0;
      job_err_q     <= '0;
      job_err_att_q <= '0;
      abort_q       <= '0;
    end else begin
      limb_o  <= '0;
      abort_q <= abort_i;

      // the flag lasts until the attempt's abort is released
      for (int j = 0; j < NumJobs; j++) begin
        if (abort_q[j] && !abort_i[j]) begin
          job_err_q[j] <= 1'b0;
        end
      end
      for (int e = 0; e < NumEnt; e++) begin
        if (valid_q[e] && err_set[e]) begin
          job_err_q[job_q[e]]     <= 1'b1;
          job_err_att_q[job_q[e]] <= attempt_q[e];
        end
      end

      for (int e = 0; e < NumEnt; e++) begin
        count_q[e] <= count_q[e] + LimbCntW'(inc_valid_i && (inc_ent_i == EntW'(e))) -
                      LimbCntW'(dec[e]);
        if (valid_q[e] && (err_set[e] || abort_i[job_q[e]])) begin
          err_q[e] <= 1'b1;
        end
      end

      if (close_i.valid) begin
        closed_q[close_i.ent] <= 1'b1;
      end

      if (retire) begin
        valid_q[retire_idx] <= 1'b0;
        if (!err_eff[retire_idx]) begin
          limb_o <= '{
              valid: 1'b1,
              job: job_q[retire_idx],
              attempt: attempt_q[retire_idx],
              step: step_q[retire_idx]
          };
        end
        if (has_next_q[retire_idx]) begin
          head_q[retire_next] <= 1'b1;
          if (err_eff[retire_idx]) begin
            err_q[retire_next] <= 1'b1;
          end
        end
      end

      if (alloc_i.valid) begin
        valid_q[alloc_i.ent]    <= 1'b1;
        job_q[alloc_i.ent]      <= alloc_i.job;
        attempt_q[alloc_i.ent]  <= alloc_i.attempt;
        step_q[alloc_i.ent]     <= alloc_i.step;
        limb_q[alloc_i.ent]     <= alloc_i.limb;
        count_q[alloc_i.ent]    <= LimbCntW'(inc_valid_i && (inc_ent_i == alloc_i.ent));
        closed_q[alloc_i.ent]   <= 1'b0;
        err_q[alloc_i.ent]      <= link_err;
        head_q[alloc_i.ent]     <= !linked;
        has_next_q[alloc_i.ent] <= 1'b0;
        if (linked) begin
          has_next_q[alloc_i.prev] <= 1'b1;
          next_q[alloc_i.prev]     <= alloc_i.ent;
        end
      end
    end
  end

  // ===========================================================================
  // Queries and outputs
  // ===========================================================================

  // jobs with writes of another attempt than their latest step outstanding
  logic [NumJobs-1:0] stale_d;
  logic [NumJobs-1:0] stale_q;

  always_comb begin
    stale_d = '0;
    for (int e = 0; e < NumEnt; e++) begin
      if (valid_q[e] && (attempt_q[e] != attempt_i[job_q[e]])) begin
        stale_d[job_q[e]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else begin
      stale_q <= stale_d;
    end
  end

  assign stale_o = stale_q;

  always_comb begin
    free_o     = 1'b0;
    free_idx_o = '0;
    busy_o     = '0;
    older_o    = 1'b0;
    for (int e = NumEnt - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        free_o     = 1'b1;
        free_idx_o = EntW'(e);
      end
      if (valid_q[e]) begin
        busy_o[job_q[e]] = 1'b1;
      end
      if (valid_q[e] && (job_q[e] == query_job_i) && (attempt_q[e] != query_attempt_i)) begin
        older_o = 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < AxiPorts; p++) begin
      err_o[p] = '{
          valid: b_err[p],
          job: job_q[bdone_i[p].ent],
          attempt: attempt_q[bdone_i[p].ent],
          cause: (bdone_i[p].resp == AxiRespDecErr) ? CauseWriteDecErr : CauseWriteSlvErr,
          step: step_q[bdone_i[p].ent],
          limb: limb_q[bdone_i[p].ent],
          detail: 64'(bdone_i[p].addr)
      };
    end
    for (int p = 0; p < AxiPorts; p++) begin
      err_o[AxiPorts+p] = '{
          valid: poison_i[p].valid,
          job: job_q[poison_i[p].ent],
          attempt: attempt_q[poison_i[p].ent],
          cause: CauseSpadDed,
          step: step_q[poison_i[p].ent],
          limb: limb_q[poison_i[p].ent],
          detail: poison_i[p].detail
      };
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_alloc_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i.valid |-> !valid_q[alloc_i.ent]);

  a_inc_live: assert property (@(posedge clk_i) disable iff (!rst_ni)
    inc_valid_i |-> (valid_q[inc_ent_i] && !closed_q[inc_ent_i]) ||
                    (alloc_i.valid && (alloc_i.ent == inc_ent_i)));

  a_close_live: assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_i.valid |-> valid_q[close_i.ent] && !closed_q[close_i.ent]);

  for (genvar p = 0; p < AxiPorts; p++) begin : g_port_check
    a_poison_live: assert property (@(posedge clk_i) disable iff (!rst_ni)
      poison_i[p].valid |-> valid_q[poison_i[p].ent]);

    a_b_live: assert property (@(posedge clk_i) disable iff (!rst_ni)
      bdone_i[p].valid && (bdone_i[p].kind != KindCpl) |-> valid_q[bdone_i[p].ent]);
  end

  for (genvar e = 0; e < NumEnt; e++) begin : g_ent_check
    a_no_underflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(dec[e]) <= 32'(count_q[e]) + 32'(inc_valid_i && (inc_ent_i == EntW'(e))));
  end

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
