// =============================================================================
// vz_store_issue.sv : burst issue to ports, fence and completion records
// =============================================================================

module vz_store_issue
  import vz_pkg::*;
  import vz_store_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // limb in service and its checked bursts
  input  logic                         act_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  st_step_t                     act_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                         act_link_i,
  input  logic [EntW-1:0]              act_prev_i,
  input  logic                         cand_valid_i,
  input  st_cand_t                     cand_i,
  output logic                         cand_take_o,
  output logic                         end_o,
  output logic                         stop_o,
  output logic [EntW-1:0]              end_ent_o,

  // job state
  input  logic [NumJobs-1:0]           abort_i,
  output st_err_t                      err_o,

  // limb entries
  input  logic                         ent_free_i,
  input  logic [EntW-1:0]              ent_idx_i,
  input  logic                         older_i,
  output st_alloc_t                    alloc_o,
  output logic                         inc_valid_o,
  output logic [EntW-1:0]              inc_ent_o,
  output st_close_t                    close_o,

  // checksum accumulators
  input  logic [NumAcc-1:0]            acc_free_i,
  input  logic [NumAcc-1:0]            acc_done_i,
  output st_acc_open_t                 acc_open_o,
  output st_acc_close_t                acc_close_o,
  output logic                         acc_drop_o,
  output logic [AccW-1:0]              acc_drop_idx_o,

  // ports
  input  logic [AxiPorts-1:0]          port_ready_i,
  output logic [AxiPorts-1:0]          push_valid_o,
  output st_push_t                     push_o,

  // completion records
  input  cpl_req_t                     cpl_req_i,
  output logic                         cpl_req_ready_o,
  output logic [AxiDataW-1:0]          cpl_data_o,
  input  logic [AxiPorts-1:0]          cpl_take_i
);

  localparam int unsigned PortW = $clog2(AxiPorts);

  // ===========================================================================
  // Port choice
  // ===========================================================================

  // first ready port at or after the round-robin pointer
  logic [PortW-1:0] rr_q;
  logic [PortW-1:0] port_sel;
  logic             port_any;

  always_comb begin
    port_sel = rr_q;
    port_any = 1'b0;
    for (int i = AxiPorts - 1; i >= 0; i--) begin
      if (port_ready_i[PortW'(32'(rr_q)+i)]) begin
        port_sel = PortW'(32'(rr_q) + i);
        port_any = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Completion record buffer
  // ===========================================================================

  // One record is held from acceptance until its W beat leaves the port.
  logic             run_q;
  logic             cpl_pend_q;
  logic             cpl_busy_q;
  logic [QueueW-1:0] cpl_queue_q;
  logic [AxiAddrW-1:0] cpl_addr_q;
  logic [AxiDataW-1:0] cpl_data_q;
  logic             cpl_accept;
  logic             cpl_go;

  assign cpl_req_ready_o = run_q && !cpl_pend_q && !cpl_busy_q;
  assign cpl_accept      = cpl_req_i.valid && cpl_req_ready_o;
  assign cpl_go          = cpl_pend_q && port_any;
  assign cpl_data_o      = cpl_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q      <= 1'b0;
      cpl_pend_q <= 1'b0;
      cpl_busy_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (cpl_accept) begin
        cpl_pend_q <= 1'b1;
      end else if (cpl_go) begin
        cpl_pend_q <= 1'b0;
        cpl_busy_q <= 1'b1;
      end else if (|cpl_take_i) begin
        cpl_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_accept) begin
      cpl_queue_q <= cpl_req_i.queue;
      cpl_addr_q  <= cpl_req_i.addr;
      cpl_data_q  <= cpl_req_i.data;
    end
  end

  // ===========================================================================
  // Burst decision
  // ===========================================================================

  // a trailer waits in its own slot so that no port holds W for its checksum
  logic                 open_q;
  logic [EntW-1:0]      open_ent_q;
  logic [AccW-1:0]      open_acc_q;
  logic [DataIdxW:0]    open_bursts_q;
  logic [AccW-1:0]      next_acc_q;
  logic                 park_q;
  logic [AxiAddrW-1:0]  park_addr_q;
  logic [EntW-1:0]      park_ent_q;
  logic [AccW-1:0]      park_acc_q;
  logic [JobW-1:0]      park_job_q;
  logic                 kill;
  logic                 bad;
  logic                 stop;
  logic                 close_open;
  logic                 park_ready;
  logic                 park_issue;
  logic                 park_drop;
  logic                 is_trailer;
  logic                 res_ok;
  logic                 go;
  logic                 go_data;
  logic                 go_park;
  logic [BeatCntW-1:0]  open_beats;

  assign kill       = act_valid_i && abort_i[act_i.job];
  assign bad        = act_valid_i && cand_valid_i && (cand_i.cause != CauseNone);
  assign stop       = kill || bad;
  assign close_open = stop && open_q;
  assign is_trailer = (cand_i.kind == KindTrailer);

  // the parked trailer leaves on a cycle with no other limb closing
  assign park_ready = park_q && acc_done_i[park_acc_q] && !close_open;
  assign park_issue = park_ready && !abort_i[park_job_q] && port_any && !cpl_go;
  assign park_drop  = park_ready && abort_i[park_job_q];

  assign res_ok  = is_trailer ? !park_q :
                   (port_any && !cpl_go && !park_issue && !older_i &&
                    (!cand_i.first || (ent_free_i && acc_free_i[next_acc_q])));
  assign go      = act_valid_i && cand_valid_i && !stop && res_ok;
  assign go_data = go && !is_trailer;
  assign go_park = go && is_trailer;

  assign cand_take_o = go || (act_valid_i && cand_valid_i && stop);
  assign end_o       = stop || go_park;
  assign open_beats  = BeatCntW'(open_bursts_q) << BeatW;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q          <= '0;
      open_q        <= 1'b0;
      open_ent_q    <= '0;
      open_acc_q    <= '0;
      open_bursts_q <= '0;
      next_acc_q    <= '0;
      park_q        <= 1'b0;
    end else begin
      if (cpl_go || park_issue || go_data) begin
        rr_q <= port_sel + 1'b1;
      end

      if (park_issue || park_drop) begin
        park_q <= 1'b0;
      end

      if (stop) begin
        open_q <= 1'b0;
      end else if (go_park) begin
        open_q <= 1'b0;
        park_q <= 1'b1;
      end else if (go_data && cand_i.first) begin
        open_q        <= 1'b1;
        open_ent_q    <= ent_idx_i;
        open_acc_q    <= next_acc_q;
        open_bursts_q <= (DataIdxW + 1)'(1);
        next_acc_q    <= next_acc_q + 1'b1;
      end else if (go_data) begin
        open_bursts_q <= open_bursts_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (go_park) begin
      park_addr_q <= cand_i.addr;
      park_ent_q  <= open_ent_q;
      park_acc_q  <= open_acc_q;
      park_job_q  <= act_i.job;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // a limb ends when its trailer is parked, the step with it on its last limb
  assign stop_o    = stop;
  assign end_ent_o = open_ent_q;

  always_comb begin
    push_valid_o = '0;
    push_o       = '0;
    if (cpl_go) begin
      push_valid_o[port_sel] = 1'b1;
      push_o.kind            = KindCpl;
      push_o.addr            = cpl_addr_q;
      push_o.ent             = EntW'(cpl_queue_q);
    end else if (park_issue) begin
      push_valid_o[port_sel] = 1'b1;
      push_o.kind            = KindTrailer;
      push_o.addr            = park_addr_q;
      push_o.ent             = park_ent_q;
      push_o.job             = park_job_q;
      push_o.acc             = park_acc_q;
    end else if (go_data) begin
      push_valid_o[port_sel] = 1'b1;
      push_o.kind            = KindData;
      push_o.addr            = cand_i.addr;
      push_o.ent             = cand_i.first ? ent_idx_i : open_ent_q;
      push_o.job             = act_i.job;
      push_o.acc             = cand_i.first ? next_acc_q : open_acc_q;
      push_o.bidx            = cand_i.bidx;
      push_o.row             = cand_i.row;
      push_o.skew0           = cand_i.skew0;
      push_o.skew1           = cand_i.skew1;
    end
  end

  always_comb begin
    alloc_o        = '0;
    inc_valid_o    = go_data || park_issue;
    inc_ent_o      = park_issue ? park_ent_q : (cand_i.first ? ent_idx_i : open_ent_q);
    close_o        = '0;
    acc_open_o     = '0;
    acc_close_o    = '0;
    acc_drop_o     = park_drop;
    acc_drop_idx_o = park_acc_q;

    if (go_data && cand_i.first) begin
      alloc_o = '{valid: 1'b1, ent: ent_idx_i, job: act_i.job, attempt: act_i.attempt,
                  step: act_i.step, limb: cand_i.limb, link: act_link_i, prev: act_prev_i};
      acc_open_o = '{valid: 1'b1, acc: next_acc_q, modulus: cand_i.modulus,
                     log_n: act_i.log_n};
    end

    if (go_park) begin
      acc_close_o = '{valid: 1'b1, acc: open_acc_q, trailer: 1'b1, beats: open_beats};
    end else if (close_open) begin
      acc_close_o = '{valid: 1'b1, acc: open_acc_q, trailer: 1'b0, beats: open_beats};
    end

    if (close_open) begin
      close_o = '{valid: 1'b1, ent: open_ent_q, err: 1'b1};
    end else if (park_issue || park_drop) begin
      close_o = '{valid: 1'b1, ent: park_ent_q, err: park_drop};
    end
  end

  // a run-time check failure of an aborted job is not reported again
  always_comb begin
    err_o = '0;
    if (bad && !kill) begin
      err_o = '{
          valid: 1'b1,
          job: act_i.job,
          attempt: act_i.attempt,
          cause: cand_i.cause,
          step: act_i.step,
          limb: cand_i.limb,
          detail: cand_i.detail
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

  a_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({act_valid_i, cand_valid_i, port_ready_i, cpl_req_i.valid, cpl_take_i}));

  a_cand_active: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_i |-> act_valid_i);

  a_limb_open: assert property (@(posedge clk_i) disable iff (!rst_ni)
    go && !cand_i.first |-> open_q);

  a_limb_new: assert property (@(posedge clk_i) disable iff (!rst_ni)
    go && cand_i.first |-> !open_q);

  a_park_fenced: assert property (@(posedge clk_i) disable iff (!rst_ni)
    park_issue |-> !abort_i[park_job_q]);

  a_push_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(push_valid_o) && ((push_valid_o & ~port_ready_i) == '0));

  a_cpl_take: assert property (@(posedge clk_i) disable iff (!rst_ni)
    |cpl_take_i |-> cpl_busy_q && $onehot(cpl_take_i));

  a_cpl_aligned: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_accept |-> cpl_req_i.addr[5:0] == '0);

  a_no_aborted_issue: assert property (@(posedge clk_i) disable iff (!rst_ni)
    go_data |-> !abort_i[act_i.job]);

  // every burst of a retried attempt waits for the aborted attempt's writes
  a_retry_fence: assert property (@(posedge clk_i) disable iff (!rst_ni)
    go_data || go_park |-> !older_i);

  a_link_prev: assert property (@(posedge clk_i) disable iff (!rst_ni)
    go_data && cand_i.first |-> act_link_i == (cand_i.limb != '0));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
