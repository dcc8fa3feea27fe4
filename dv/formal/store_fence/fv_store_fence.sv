// =============================================================================
// fv_store_fence.sv : store retry fence and step table invariants
// =============================================================================

module fv_store_fence
  import vz_pkg::*;
  import vz_store_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,

  // tracked limb entry, job and step record
  input logic        [    EntW-1:0]   ent_sel_i,
  input logic        [    JobW-1:0]   job_sel_i,
  input logic        [    RecW-1:0]   rec_sel_i,

  // dispatch and producer progress
  input step_cmd_t                    step_cmd_i,
  input logic                         step_valid_i,
  input logic        [   LimbW-1:0]   prog_count_i,

  // address generation
  input st_step_t                     act_i,
  input logic                         act_link_i,
  input logic        [    EntW-1:0]   act_prev_i,
  input logic                         cand_valid_i,
  input st_cand_t                     cand_i,
  input logic                         wb_done_i,
  input st_rec_state_t                wb_state_i,

  // the other half of the engine, free in a proof that leaves it out
  input logic                         srv_valid_i,
  input logic        [    RecW-1:0]   srv_idx_i,
  input logic        [ NumJobs-1:0][AttemptW-1:0] attempt_i,
  input logic                         end_i,
  input logic                         stop_i,
  input logic        [ NumJobs-1:0]   stale_i,

  // checksum accumulators
  input logic        [  NumAcc-1:0]   acc_free_i,
  input logic        [  NumAcc-1:0]   acc_done_i,

  // ports and completion records
  input logic        [AxiPorts-1:0]   port_ready_i,
  input cpl_req_t                     cpl_req_i,
  input logic        [AxiPorts-1:0]   cpl_take_i,
  input st_bdone_t   [AxiPorts-1:0]   bdone_i,
  input st_poison_t  [AxiPorts-1:0]   poison_i,

  // job state
  input logic        [ NumJobs-1:0]   abort_i
);

  localparam int unsigned OutW = LimbCntW;
  localparam int unsigned DoneW = $clog2(AxiPorts + 1);
  localparam int unsigned HeldW = $clog2(NumRec + 1);

  // ===========================================================================
  // Step records
  // ===========================================================================

  logic                             step_ready;
  logic          [   NumJobs-1:0]   room;
  step_tag_t                        start;
  prog_query_t                      prog_query;
  logic                             srv_ready;
  logic                             srv_valid;
  logic          [      RecW-1:0]   srv_idx;
  st_step_t                         srv_step;
  st_rec_state_t                    srv_state;
  st_wb_t                           wb;
  logic          [   NumJobs-1:0][AttemptW-1:0] job_attempt;
  logic          [   NumJobs-1:0]   job_stale;
  logic          [   NumJobs-1:0]   steps_busy;

  // The fence proof leaves the step records out, so address generation
  // takes any record at any time and the attempts per job are free. The
  // step proof leaves issue and limb tracking out, so limbs end at any time
  // and any job may be fenced.
`ifdef FV_FENCE
  assign step_ready  = 1'b0;
  assign room        = '0;
  assign start       = '0;
  assign prog_query  = '0;
  assign srv_valid   = srv_valid_i;
  assign srv_idx     = srv_idx_i;
  assign srv_step    = '0;
  assign srv_state   = '0;
  assign job_attempt = attempt_i;
  assign steps_busy  = '0;
`else
  vz_store_steps u_steps (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .step_cmd_i   (step_cmd_i),
    .step_valid_i (step_valid_i),
    .step_ready_o (step_ready),
    .room_o       (room),
    .start_o      (start),
    .prog_query_o (prog_query),
    .prog_count_i (prog_count_i),
    .srv_ready_i  (srv_ready),
    .srv_valid_o  (srv_valid),
    .srv_idx_o    (srv_idx),
    .srv_step_o   (srv_step),
    .srv_state_o  (srv_state),
    .wb_i         (wb),
    .abort_i      (abort_i),
    .attempt_o    (job_attempt),
    .stale_i      (job_stale),
    .busy_o       (steps_busy)
  );
`endif

  // ===========================================================================
  // Address generation control
  // ===========================================================================

  // The limb in service runs from the record hand-over to the end of the
  // limb, and the record is written back in the next cycle, as address
  // generation does. Its step fields, addresses and checks are free.
  logic            act_q;
  logic [RecW-1:0] act_rec_q;
  logic            end_limb;
  logic            stop_limb;
  logic [EntW-1:0] end_ent;

  assign srv_ready = !act_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q     <= 1'b0;
      act_rec_q <= '0;
      wb        <= '0;
    end else begin
      wb.valid <= act_q && end_limb;
      wb.idx   <= act_rec_q;
      wb.done  <= stop_limb || wb_done_i;
      wb.state <= wb_state_i;
      if (srv_valid) begin
        act_q     <= 1'b1;
        act_rec_q <= srv_idx;
      end else if (act_q && end_limb) begin
        act_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Issue and limb tracking
  // ===========================================================================

  logic                         cand_take;
  st_err_t                      issue_err;
  logic                         ent_free;
  logic          [  EntW-1:0]   ent_idx;
  logic                         older;
  st_alloc_t                    alloc;
  logic                         inc_valid;
  logic          [  EntW-1:0]   inc_ent;
  st_close_t                    close;
  st_acc_open_t                 acc_open;
  st_acc_close_t                acc_close;
  logic                         acc_drop;
  logic          [  AccW-1:0]   acc_drop_idx;
  logic          [AxiPorts-1:0] push_valid;
  st_push_t                     push;
  logic                         cpl_req_ready;
  logic          [AxiDataW-1:0] cpl_data;
  logic          [ NumJobs-1:0] limbs_busy;
  step_tag_t                    limb_done;
  st_err_t       [2*AxiPorts-1:0] limbs_err;

`ifdef FV_STEPS
  assign cand_take     = 1'b0;
  assign end_limb      = end_i;
  assign stop_limb     = stop_i;
  assign end_ent       = '0;
  assign issue_err     = '0;
  assign ent_free      = 1'b0;
  assign ent_idx       = '0;
  assign older         = 1'b0;
  assign alloc         = '0;
  assign inc_valid     = 1'b0;
  assign inc_ent       = '0;
  assign close         = '0;
  assign acc_open      = '0;
  assign acc_close     = '0;
  assign acc_drop      = 1'b0;
  assign acc_drop_idx  = '0;
  assign push_valid    = '0;
  assign push          = '0;
  assign cpl_req_ready = 1'b0;
  assign cpl_data      = '0;
  assign limbs_busy    = '0;
  assign limb_done     = '0;
  assign limbs_err     = '0;
  assign job_stale     = stale_i;
`else
  vz_store_issue u_issue (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .act_valid_i     (act_q),
    .act_i           (act_i),
    .act_link_i      (act_link_i),
    .act_prev_i      (act_prev_i),
    .cand_valid_i    (cand_valid_i),
    .cand_i          (cand_i),
    .cand_take_o     (cand_take),
    .end_o           (end_limb),
    .stop_o          (stop_limb),
    .end_ent_o       (end_ent),
    .abort_i         (abort_i),
    .err_o           (issue_err),
    .ent_free_i      (ent_free),
    .ent_idx_i       (ent_idx),
    .older_i         (older),
    .alloc_o         (alloc),
    .inc_valid_o     (inc_valid),
    .inc_ent_o       (inc_ent),
    .close_o         (close),
    .acc_free_i      (acc_free_i),
    .acc_done_i      (acc_done_i),
    .acc_open_o      (acc_open),
    .acc_close_o     (acc_close),
    .acc_drop_o      (acc_drop),
    .acc_drop_idx_o  (acc_drop_idx),
    .port_ready_i    (port_ready_i),
    .push_valid_o    (push_valid),
    .push_o          (push),
    .cpl_req_i       (cpl_req_i),
    .cpl_req_ready_o (cpl_req_ready),
    .cpl_data_o      (cpl_data),
    .cpl_take_i      (cpl_take_i)
  );

  vz_store_limbs u_limbs (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .free_o          (ent_free),
    .free_idx_o      (ent_idx),
    .alloc_i         (alloc),
    .inc_valid_i     (inc_valid),
    .inc_ent_i       (inc_ent),
    .close_i         (close),
    .query_job_i     (act_i.job),
    .query_attempt_i (act_i.attempt),
    .older_o         (older),
    .bdone_i         (bdone_i),
    .poison_i        (poison_i),
    .abort_i         (abort_i),
    .attempt_i       (job_attempt),
    .stale_o         (job_stale),
    .busy_o          (limbs_busy),
    .limb_o          (limb_done),
    .err_o           (limbs_err)
  );
`endif

  // ===========================================================================
  // Tracked limb entry
  // ===========================================================================

  // Bursts of the tracked entry from their push to their write response,
  // and the job and attempt of the limb it holds.
  logic [    EntW-1:0] ent_q;
  logic                e_alloc;
  logic                e_inc;
  logic                e_close;
  logic [   DoneW-1:0] e_done;
  logic                e_open_q;
  logic [    JobW-1:0] e_job_q;
  logic [AttemptW-1:0] e_attempt_q;
  logic [    OutW-1:0] out_q;
  logic                e_seen_q;
  logic                mixed;

  fv_store_entry u_entry (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ent_i       (ent_sel_i),
    .alloc_i     (alloc),
    .inc_valid_i (inc_valid),
    .inc_ent_i   (inc_ent),
    .close_i     (close),
    .bdone_i     (bdone_i),
    .alloc_o     (e_alloc),
    .inc_o       (e_inc),
    .close_o     (e_close),
    .done_o      (e_done),
    .open_o      (e_open_q),
    .job_o       (e_job_q),
    .attempt_o   (e_attempt_q),
    .out_o       (out_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_seen_q <= 1'b0;
    end else if (e_alloc) begin
      e_seen_q <= 1'b0;
    end else if (out_q != '0) begin
      e_seen_q <= 1'b1;
    end
  end

  // another valid entry of the tracked entry's job with another attempt
`ifdef FV_STEPS
  assign mixed = 1'b0;
`else
  always_comb begin
    mixed = 1'b0;
    for (int e = 0; e < NumEnt; e++) begin
      if (u_limbs.valid_q[ent_sel_i] && u_limbs.valid_q[e] &&
          (u_limbs.job_q[e] == u_limbs.job_q[ent_sel_i]) &&
          (u_limbs.attempt_q[e] != u_limbs.attempt_q[ent_sel_i])) begin
        mixed = 1'b1;
      end
    end
  end
`endif

  // ===========================================================================
  // Pushed bursts
  // ===========================================================================

  // A data burst belongs to the limb in service. A trailer belongs to the
  // limb whose trailer was parked, whatever limb is in service when it goes.
  logic                limb_open_q;
  logic [    JobW-1:0] limb_job_q;
  logic [AttemptW-1:0] limb_attempt_q;
  logic                go_first;
  logic                go_park;
  logic [AttemptW-1:0] park_attempt_q;
  logic                push_any;
  logic [AttemptW-1:0] push_attempt;
  logic                cpl_out_q;

  assign go_first = cand_take && cand_valid_i && !stop_limb && (cand_i.kind == KindData) &&
                    cand_i.first;
  assign go_park  = cand_take && cand_valid_i && !stop_limb && (cand_i.kind == KindTrailer);

  assign push_any     = (push_valid != '0) && (push.kind != KindCpl);
  assign push_attempt = (push.kind == KindTrailer) ? park_attempt_q : act_i.attempt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limb_open_q    <= 1'b0;
      limb_job_q     <= '0;
      limb_attempt_q <= '0;
      park_attempt_q <= '0;
      cpl_out_q      <= 1'b0;
    end else begin
      if (end_limb) begin
        limb_open_q <= 1'b0;
      end else if (go_first) begin
        limb_open_q    <= 1'b1;
        limb_job_q     <= act_i.job;
        limb_attempt_q <= act_i.attempt;
      end
      if (go_park) begin
        park_attempt_q <= act_i.attempt;
      end
      if ((push_valid != '0) && (push.kind == KindCpl)) begin
        cpl_out_q <= 1'b1;
      end else if (cpl_take_i != '0) begin
        cpl_out_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Tracked job and step record
  // ===========================================================================

  // The tracked record holds a step from its acceptance until address
  // generation writes it back done, or its job is aborted while it is not
  // in service.
  logic [    RecW-1:0] rec_q;
  logic [    JobW-1:0] job_q;
  logic                accept;
  logic                r_accept;
  logic                r_serve;
  logic                r_in_service;
  logic                r_done;
  logic                r_drop;
  logic                r_live_q;
  logic                r_serving_q;
  logic [    JobW-1:0] r_job_q;
  logic [   HeldW-1:0] held;

  assign accept       = step_valid_i && step_ready;
`ifdef FV_FENCE
  assign r_accept     = 1'b0;
`else
  assign r_accept     = accept && (u_steps.free_idx == rec_sel_i);
`endif
  assign r_serve      = srv_valid && (srv_idx == rec_sel_i);
  assign r_in_service = r_serving_q || r_serve;
  assign r_done       = wb.valid && wb.done && (wb.idx == rec_sel_i);
  assign r_drop       = r_live_q && !r_in_service && abort_i[r_job_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_live_q    <= 1'b0;
      r_serving_q <= 1'b0;
      r_job_q     <= '0;
    end else begin
      if (r_serve) begin
        r_serving_q <= 1'b1;
      end else if (wb.valid && (wb.idx == rec_sel_i)) begin
        r_serving_q <= 1'b0;
      end
      if (r_accept) begin
        r_live_q <= 1'b1;
        r_job_q  <= step_cmd_i.job;
      end else if (r_done || r_drop) begin
        r_live_q <= 1'b0;
      end
    end
  end

`ifdef FV_FENCE
  assign held = '0;
`else
  always_comb begin
    held = '0;
    for (int r = 0; r < NumRec; r++) begin
      held = held + HeldW'(u_steps.valid_q[r] && (u_steps.job_q[r] == job_sel_i));
    end
  end
`endif

  always_ff @(posedge clk_i) begin
    ent_q <= ent_sel_i;
    rec_q <= rec_sel_i;
    job_q <= job_sel_i;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // verilog_format: off
  // every trace starts in reset
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      f_start_reset: assume (!rst_ni);
    end
  end

  f_sel_fixed: assume property (@(posedge clk_i)
    start_q || ((ent_sel_i == ent_q) && (rec_sel_i == rec_q) && (job_sel_i == job_q)));

  // Address generation: candidates only for the limb in service, a first
  // data burst exactly when no limb is open, and the step held while its
  // limb is open.
  f_cand_act: assume property (@(posedge clk_i) !rst_ni || !cand_valid_i || act_q);
  f_cand_kind: assume property (@(posedge clk_i)
    !rst_ni || !cand_valid_i || (cand_i.kind == KindData) || (cand_i.kind == KindTrailer));
  f_cand_first: assume property (@(posedge clk_i)
    !rst_ni || !cand_valid_i ||
    (((cand_i.kind == KindData) && cand_i.first) == !limb_open_q));
  f_cand_trailer: assume property (@(posedge clk_i)
    !rst_ni || !cand_valid_i || (cand_i.kind != KindTrailer) || !cand_i.first);
  f_limb_held: assume property (@(posedge clk_i)
    !rst_ni || !limb_open_q ||
    (act_q && (act_i.job == limb_job_q) && (act_i.attempt == limb_attempt_q)));

  // Ports: completion records are taken once, after their push, and the
  // tracked entry's responses follow its bursts. A limb has at most 257
  // bursts, so the count stays far from its 9-bit limit.
  f_cpl_take: assume property (@(posedge clk_i)
    !rst_ni || (cpl_take_i == '0) || (cpl_out_q && ((cpl_take_i & (cpl_take_i - 1'b1)) == '0)));
  f_done_issued: assume property (@(posedge clk_i) !rst_ni || (OutW'(e_done) <= out_q));
  f_inc_limit: assume property (@(posedge clk_i) !rst_ni || !e_inc || (out_q < OutW'(300)));

`ifdef FV_FENCE
  // No burst of another attempt of the tracked entry's job is pushed to a
  // port while a burst of the entry has no write response.
  f_fence: assert property (@(posedge clk_i)
    !rst_ni || !push_any || (push.job != e_job_q) || (push_attempt == e_attempt_q) ||
    (out_q == '0));

  // the unit's own state, stated for induction
  f_count: assert property (@(posedge clk_i) !rst_ni || (u_limbs.count_q[ent_sel_i] == out_q));
  f_entry: assert property (@(posedge clk_i)
    !rst_ni || ((out_q == '0) && !e_open_q) ||
    (u_limbs.valid_q[ent_sel_i] && (u_limbs.job_q[ent_sel_i] == e_job_q) &&
     (u_limbs.attempt_q[ent_sel_i] == e_attempt_q)));
  f_entry_open: assert property (@(posedge clk_i)
    !rst_ni || (e_open_q == (u_limbs.valid_q[ent_sel_i] && !u_limbs.closed_q[ent_sel_i])));
  f_one_attempt: assert property (@(posedge clk_i) !rst_ni || !mixed);
  f_open: assert property (@(posedge clk_i)
    !rst_ni || (u_issue.open_q == limb_open_q));
  f_open_entry: assert property (@(posedge clk_i)
    !rst_ni || !u_issue.open_q ||
    (u_limbs.valid_q[u_issue.open_ent_q] && !u_limbs.closed_q[u_issue.open_ent_q] &&
     (u_limbs.job_q[u_issue.open_ent_q] == limb_job_q) &&
     (u_limbs.attempt_q[u_issue.open_ent_q] == limb_attempt_q)));
  f_park_open: assert property (@(posedge clk_i)
    !rst_ni || !u_issue.park_q || !u_issue.open_q || (u_issue.park_ent_q != u_issue.open_ent_q));
  f_park_entry: assert property (@(posedge clk_i)
    !rst_ni || !u_issue.park_q ||
    (u_limbs.valid_q[u_issue.park_ent_q] && !u_limbs.closed_q[u_issue.park_ent_q] &&
     (u_limbs.job_q[u_issue.park_ent_q] == u_issue.park_job_q) &&
     (u_limbs.attempt_q[u_issue.park_ent_q] == park_attempt_q)));
`endif

`ifdef FV_STEPS
  // At most two steps of a job are held, and room is offered exactly when
  // the job holds fewer.
  f_two_per_job: assert property (@(posedge clk_i) !rst_ni || (held <= HeldW'(RecPerJob)));
  f_room: assert property (@(posedge clk_i)
    !rst_ni || (room[job_sel_i] == (held < HeldW'(RecPerJob))));

  // A step is neither lost nor duplicated: the tracked record holds its
  // step from acceptance to its done write-back or abort, no step is
  // accepted into it meanwhile, and it is handed out only while it is not
  // in service and no other limb is.
  f_rec_held: assert property (@(posedge clk_i)
    !rst_ni || (u_steps.valid_q[rec_sel_i] == r_live_q));
  f_rec_job: assert property (@(posedge clk_i)
    !rst_ni || !r_live_q || (u_steps.job_q[rec_sel_i] == r_job_q));
  f_rec_free: assert property (@(posedge clk_i) !rst_ni || !r_accept || !r_live_q);
  f_rec_serve: assert property (@(posedge clk_i)
    !rst_ni || !r_serve || (r_live_q && !r_serving_q));
  f_rec_serving: assert property (@(posedge clk_i)
    !rst_ni || (u_steps.serving_q[rec_sel_i] == r_in_service));
  f_serve_one: assert property (@(posedge clk_i) !rst_ni || !srv_valid || !act_q);

  // address generation's own record, stated for induction
  f_act_rec: assert property (@(posedge clk_i)
    !rst_ni || !act_q || (act_rec_q != rec_sel_i) || r_serving_q);
  f_wb_rec: assert property (@(posedge clk_i)
    !rst_ni || !wb.valid || (wb.idx != rec_sel_i) || r_serving_q);
  f_serving_live: assert property (@(posedge clk_i) !rst_ni || !r_serving_q || r_live_q);
  f_serve_wb: assert property (@(posedge clk_i) !rst_ni || !srv_valid || !wb.valid);
  f_wb_idle: assert property (@(posedge clk_i) !rst_ni || !wb.valid || !act_q);
  f_serving_act: assert property (@(posedge clk_i)
    !rst_ni || !r_serving_q || (act_q && (act_rec_q == rec_sel_i)) ||
    (wb.valid && (wb.idx == rec_sel_i)));
`endif

`ifdef FV_COVER
  // reachable cases
  c_fence_wait: cover property (@(posedge clk_i)
    rst_ni && act_q && cand_valid_i && older && (act_i.job == e_job_q) &&
    (act_i.attempt != e_attempt_q) && (out_q != '0) && (port_ready_i != '0));
  c_fence_pass: cover property (@(posedge clk_i)
    rst_ni && push_any && (push.job == e_job_q) && (push_attempt != e_attempt_q) && e_seen_q &&
    !u_limbs.valid_q[ent_sel_i]);
  c_two_steps: cover property (@(posedge clk_i)
    rst_ni && (held == HeldW'(RecPerJob)) && !room[job_sel_i]);
  c_rec_drop: cover property (@(posedge clk_i) rst_ni && r_drop && r_live_q);
  c_rec_done: cover property (@(posedge clk_i) rst_ni && r_done && r_live_q);
`endif
  // verilog_format: on

endmodule
