// =============================================================================
// vz_store.sv : store engine, AXI write managers and write tracking
// =============================================================================

module vz_store
  import vz_pkg::*;
  import vz_store_pkg::*;
#(
  parameter vz_cfg_t     Cfg           = VzDefaultCfg,
  // longest wait of a presented beat that the scratchpad allows
  parameter int unsigned XferWaitBound = SpadYieldAfter + 1
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // steps and progress
  input  step_cmd_t                   step_cmd_i,
  input  logic                        step_valid_i,
  output logic                        step_ready_o,
  output logic [NumJobs-1:0]          step_room_o,
  output unit_prog_t                  unit_prog_o,
  output prog_query_t                 prog_query_o,
  input  logic [LimbW-1:0]            prog_count_i,
  output mod_rd_req_t                 mod_rd_req_o,
  input  mod_rd_rsp_t                 mod_rd_rsp_i,

  // job state and errors
  input  logic [NumJobs-1:0]          abort_mask_i,
  output logic [NumJobs-1:0]          busy_o,
  output err_event_t                  err_event_o,

  // completion records
  input  cpl_req_t                    cpl_req_i,
  output logic                        cpl_req_ready_o,
  output cpl_rsp_t                    cpl_rsp_o,

  // scratchpad read client, one grant per group
  output spad_rd_req_t                spad_rd_req_o,
  input  logic [SpadGroups-1:0]       spad_rd_gnt_i,
  input  logic                        spad_rd_block_i,
  input  spad_rd_rsp_t                spad_rd_rsp_i,
  output logic [NumJobs-1:0]          xfer_refused_o,
  output logic [NumJobs-1:0]          turn_wait_o,

  // AXI write channels
  output axi_ax_t [AxiPorts-1:0]      aw_o,
  output logic    [AxiPorts-1:0]      aw_valid_o,
  input  logic    [AxiPorts-1:0]      aw_ready_i,
  output axi_w_t  [AxiPorts-1:0]      w_o,
  output logic    [AxiPorts-1:0]      w_valid_o,
  input  logic    [AxiPorts-1:0]      w_ready_i,
  input  axi_b_t  [AxiPorts-1:0]      b_i,
  input  logic    [AxiPorts-1:0]      b_valid_i,
  output logic    [AxiPorts-1:0]      b_ready_o
);

  localparam int unsigned NumCand = 2 * AxiPorts + 1;
  localparam int unsigned CandIss = 0;
  localparam int unsigned CandRd = 1;
  localparam int unsigned CandB = AxiPorts + 1;

  if ((Cfg.AxiPorts != AxiPorts) || (Cfg.AxiIdWidth != AxiIdW) ||
      (Cfg.AxiMaxWrites != NumTrk) || (Cfg.AxiDataWidth != AxiDataW)) begin : g_cfg_check
    $error("vz_store: the configuration must match the package AXI sizes");
  end

  // ===========================================================================
  // Fence mask
  // ===========================================================================

  logic [NumJobs-1:0] abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= abort_mask_i;
    end
  end

  // ===========================================================================
  // Step records and address generation
  // ===========================================================================

  logic               srv_ready;
  logic               srv_valid;
  logic [RecW-1:0]    srv_idx;
  st_step_t           srv_step;
  st_rec_state_t      srv_state;
  st_wb_t             wb;
  logic [NumJobs-1:0] steps_busy;
  logic [NumJobs-1:0][AttemptW-1:0] job_attempt;
  logic [NumJobs-1:0] job_stale;
  logic [NumJobs-1:0] turn_ready;
  logic               act_valid;
  st_step_t           act;
  logic               act_link;
  logic [EntW-1:0]    act_prev;
  logic               limb_end;
  logic               limb_stop;
  logic [EntW-1:0]    end_ent;
  logic               cand_valid;
  st_cand_t           cand;
  logic               cand_take;

  vz_store_steps u_steps (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .step_cmd_i   (step_cmd_i),
    .step_valid_i (step_valid_i),
    .step_ready_o (step_ready_o),
    .room_o       (step_room_o),
    .start_o      (unit_prog_o.start),
    .prog_query_o (prog_query_o),
    .prog_count_i (prog_count_i),
    .srv_ready_i  (srv_ready),
    .srv_valid_o  (srv_valid),
    .srv_idx_o    (srv_idx),
    .srv_step_o   (srv_step),
    .srv_state_o  (srv_state),
    .wb_i         (wb),
    .abort_i      (abort_q),
    .attempt_o    (job_attempt),
    .stale_i      (job_stale),
    .busy_o       (steps_busy),
    .turn_wait_o  (turn_ready)
  );

  vz_store_agen u_agen (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .srv_ready_o  (srv_ready),
    .srv_valid_i  (srv_valid),
    .srv_idx_i    (srv_idx),
    .srv_step_i   (srv_step),
    .srv_state_i  (srv_state),
    .wb_o         (wb),
    .act_valid_o  (act_valid),
    .act_o        (act),
    .act_link_o   (act_link),
    .act_prev_o   (act_prev),
    .end_i        (limb_end),
    .stop_i       (limb_stop),
    .end_ent_i    (end_ent),
    .mod_rd_req_o (mod_rd_req_o),
    .mod_rd_rsp_i (mod_rd_rsp_i),
    .cand_valid_o (cand_valid),
    .cand_o       (cand),
    .cand_take_i  (cand_take)
  );

  // ===========================================================================
  // Issue
  // ===========================================================================

  st_err_t [NumCand-1:0]           err_cand;
  logic                            ent_free;
  logic [EntW-1:0]                 ent_idx;
  logic                            older;
  st_alloc_t                       alloc;
  logic                            inc_valid;
  logic [EntW-1:0]                 inc_ent;
  st_close_t                       close;
  logic [NumAcc-1:0]               acc_free;
  st_acc_open_t                    acc_open;
  st_acc_close_t                   acc_close;
  logic [NumAcc-1:0]               acc_done;
  logic                            acc_drop;
  logic [AccW-1:0]                 acc_drop_idx;
  logic [AxiPorts-1:0]             port_ready;
  logic [AxiPorts-1:0]             push_valid;
  st_push_t                        push;
  logic [AxiDataW-1:0]             cpl_data;
  logic [AxiPorts-1:0]             cpl_take;

  vz_store_issue u_issue (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .act_valid_i     (act_valid),
    .act_i           (act),
    .act_link_i      (act_link),
    .act_prev_i      (act_prev),
    .cand_valid_i    (cand_valid),
    .cand_i          (cand),
    .cand_take_o     (cand_take),
    .end_o           (limb_end),
    .stop_o          (limb_stop),
    .end_ent_o       (end_ent),
    .abort_i         (abort_q),
    .err_o           (err_cand[CandIss]),
    .ent_free_i      (ent_free),
    .ent_idx_i       (ent_idx),
    .older_i         (older),
    .alloc_o         (alloc),
    .inc_valid_o     (inc_valid),
    .inc_ent_o       (inc_ent),
    .close_o         (close),
    .acc_free_i      (acc_free),
    .acc_done_i      (acc_done),
    .acc_open_o      (acc_open),
    .acc_close_o     (acc_close),
    .acc_drop_o      (acc_drop),
    .acc_drop_idx_o  (acc_drop_idx),
    .port_ready_i    (port_ready),
    .push_valid_o    (push_valid),
    .push_o          (push),
    .cpl_req_i       (cpl_req_i),
    .cpl_req_ready_o (cpl_req_ready_o),
    .cpl_data_o      (cpl_data),
    .cpl_take_i      (cpl_take)
  );

  // ===========================================================================
  // Ports
  // ===========================================================================

  st_bdone_t  [AxiPorts-1:0]                                bdone;
  logic       [AxiPorts-1:0][SpadGroups-1:0]                rd_valid;
  st_rdreq_t  [AxiPorts-1:0][SpadGroups-1:0]                rd_req;
  logic       [AxiPorts-1:0][SpadGroups-1:0]                rd_take;
  logic       [SpadGroups-1:0]                              land_valid;
  st_rdtag_t  [SpadGroups-1:0]                              land_tag;
  logic       [SpadGroups-1:0][AxiDataW-1:0]                land_data;
  logic       [SpadGroups-1:0]                              land_poison;
  st_sum_t    [AxiPorts-1:0]                                sum;
  st_poison_t [AxiPorts-1:0]                                poison;
  st_trl_t    [NumAcc-1:0]                                  trl;
  logic       [AxiPorts-1:0]                                trl_take;
  logic       [AxiPorts-1:0][AccW-1:0]                      trl_acc;
  logic       [AxiPorts-1:0]                                w_moved;
  logic       [AxiPorts-1:0][JobW-1:0]                      w_moved_job;

  for (genvar p = 0; p < AxiPorts; p++) begin : g_port
    logic     [SpadGroups-1:0] port_land;
    st_slot_t [SpadGroups-1:0] port_slot;

    always_comb begin
      for (int g = 0; g < SpadGroups; g++) begin
        port_land[g] = land_valid[g] && (land_tag[g].port == p);
        port_slot[g] = land_tag[g].slot;
      end
    end

    vz_store_port u_port (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ready_o       (port_ready[p]),
      .push_i        (push_valid[p]),
      .push_data_i   (push),
      .aw_o          (aw_o[p]),
      .aw_valid_o    (aw_valid_o[p]),
      .aw_ready_i    (aw_ready_i[p]),
      .w_o           (w_o[p]),
      .w_valid_o     (w_valid_o[p]),
      .w_ready_i     (w_ready_i[p]),
      .b_i           (b_i[p]),
      .b_valid_i     (b_valid_i[p]),
      .b_ready_o     (b_ready_o[p]),
      .bdone_o       (bdone[p]),
      .rd_valid_o    (rd_valid[p]),
      .rd_req_o      (rd_req[p]),
      .rd_take_i     (rd_take[p]),
      .land_valid_i  (port_land),
      .land_slot_i   (port_slot),
      .land_data_i   (land_data),
      .land_poison_i (land_poison),
      .sum_o         (sum[p]),
      .poison_o      (poison[p]),
      .w_moved_o     (w_moved[p]),
      .w_moved_job_o (w_moved_job[p]),
      .trl_i         (trl),
      .trl_take_o    (trl_take[p]),
      .trl_acc_o     (trl_acc[p]),
      .cpl_data_i    (cpl_data),
      .cpl_take_o    (cpl_take[p]),
      .abort_i       (abort_q)
    );
  end

  // ===========================================================================
  // Scratchpad reads and checksums
  // ===========================================================================

  logic [NumJobs-1:0] rd_granted;

  vz_store_rdsched #(
    .XferWaitBound (XferWaitBound)
  ) u_rdsched (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rd_valid_i      (rd_valid),
    .rd_req_i        (rd_req),
    .rd_take_o       (rd_take),
    .spad_rd_req_o   (spad_rd_req_o),
    .spad_rd_gnt_i   (spad_rd_gnt_i),
    .spad_rd_block_i (spad_rd_block_i),
    .spad_rd_rsp_i   (spad_rd_rsp_i),
    .land_valid_o    (land_valid),
    .land_tag_o      (land_tag),
    .land_data_o     (land_data),
    .land_poison_o   (land_poison),
    .refused_o       (xfer_refused_o),
    .granted_o       (rd_granted)
  );

  vz_store_csum u_csum (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .sum_i       (sum),
    .open_i      (acc_open),
    .close_i     (acc_close),
    .drop_i      (acc_drop),
    .drop_acc_i  (acc_drop_idx),
    .free_o      (acc_free),
    .trl_o       (trl),
    .trl_take_i  (trl_take),
    .trl_acc_i   (trl_acc)
  );

  always_comb begin
    for (int a = 0; a < NumAcc; a++) begin
      acc_done[a] = trl[a].valid;
    end
  end

  // ===========================================================================
  // Write tracking and errors
  // ===========================================================================

  logic [NumJobs-1:0]              limbs_busy;
  logic [NumJobs-1:0]              err_pend;
  logic [AxiPorts-1:0]             cpl_valid;
  logic [AxiPorts-1:0][QueueW-1:0] cpl_queue;
  logic [AxiPorts-1:0]             cpl_ok;
  st_err_t [2*AxiPorts-1:0]        limbs_err;

  vz_store_limbs u_limbs (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .free_o          (ent_free),
    .free_idx_o      (ent_idx),
    .alloc_i         (alloc),
    .inc_valid_i     (inc_valid),
    .inc_ent_i       (inc_ent),
    .close_i         (close),
    .query_job_i     (act.job),
    .query_attempt_i (act.attempt),
    .older_o         (older),
    .bdone_i         (bdone),
    .poison_i        (poison),
    .abort_i         (abort_q),
    .attempt_i       (job_attempt),
    .stale_o         (job_stale),
    .busy_o          (limbs_busy),
    .limb_o          (unit_prog_o.limb),
    .err_o           (limbs_err)
  );

  assign err_cand[CandRd+AxiPorts-1:CandRd] = limbs_err[2*AxiPorts-1:AxiPorts];
  assign err_cand[CandB+AxiPorts-1:CandB]   = limbs_err[AxiPorts-1:0];

  always_comb begin
    for (int p = 0; p < AxiPorts; p++) begin
      cpl_valid[p] = bdone[p].valid && (bdone[p].kind == KindCpl);
      cpl_queue[p] = bdone[p].ent[QueueW-1:0];
      cpl_ok[p]    = (bdone[p].resp == AxiRespOkay);
    end
  end

  vz_store_err #(
    .NumCand(NumCand)
  ) u_err (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cand_i       (err_cand),
    .step_push_i  (step_valid_i && step_ready_o),
    .step_job_i   (step_cmd_i.job),
    .step_queue_i (step_cmd_i.queue),
    .abort_i      (abort_q),
    .pend_o       (err_pend),
    .err_event_o  (err_event_o),
    .cpl_valid_i  (cpl_valid),
    .cpl_queue_i  (cpl_queue),
    .cpl_ok_i     (cpl_ok),
    .cpl_rsp_o    (cpl_rsp_o)
  );

  // any B error of an entry is in err_pend by the time its limb count drains
  assign busy_o = steps_busy | limbs_busy | err_pend;

  // ===========================================================================
  // Turn waits for the watchdog
  // ===========================================================================

  // A job whose STORE has its next limb ready and waits for its turn is
  // reported only if another job had a read grant or a W beat in that cycle
  // or the 16 before it. A stalled engine therefore lets every waiting job
  // count again. Grants, W beats and ready records arrive one cycle old and
  // the report is registered once more, two cycles after the wait.
  localparam int unsigned MoveWindow = 16;
  localparam int unsigned MoveCntW = $clog2(MoveWindow + 1);

  logic [NumJobs-1:0]               w_moved_d;
  logic [NumJobs-1:0]               w_moved_q;
  logic [NumJobs-1:0]               moved;
  logic [NumJobs-1:0][MoveCntW-1:0] recent_q;
  logic [NumJobs-1:0]               mover;
  logic                             any_mover;
  logic                             two_movers;
  logic [NumJobs-1:0]               turn_wait_q;

  always_comb begin
    w_moved_d = '0;
    for (int p = 0; p < AxiPorts; p++) begin
      if (w_moved[p]) begin
        w_moved_d[w_moved_job[p]] = 1'b1;
      end
    end
  end

  assign moved = rd_granted | w_moved_q;

  always_comb begin
    any_mover  = 1'b0;
    two_movers = 1'b0;
    for (int j = 0; j < NumJobs; j++) begin
      mover[j]   = moved[j] || (recent_q[j] != '0);
      two_movers = two_movers || (any_mover && mover[j]);
      any_mover  = any_mover || mover[j];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_moved_q   <= '0;
      recent_q    <= '0;
      turn_wait_q <= '0;
    end else begin
      w_moved_q <= w_moved_d;
      for (int j = 0; j < NumJobs; j++) begin
        if (moved[j]) begin
          recent_q[j] <= MoveCntW'(MoveWindow);
        end else if (recent_q[j] != '0) begin
          recent_q[j] <= recent_q[j] - 1'b1;
        end
        turn_wait_q[j] <= turn_ready[j] && (two_movers || (any_mover && !mover[j]));
      end
    end
  end

  assign turn_wait_o = turn_wait_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({step_valid_i, abort_mask_i, cpl_req_i.valid, spad_rd_gnt_i, aw_ready_i,
                 w_ready_i, b_valid_i}));

  a_reset_quiet: assert property (@(posedge clk_i)
    !rst_ni && $past(!rst_ni) |-> (aw_valid_o == '0) && (w_valid_o == '0) && (b_ready_o == '0) &&
                !step_ready_o && !cpl_req_ready_o);

  logic [NumJobs-1:0] busy_past_q;

  always_ff @(posedge clk_i) begin
    busy_past_q <= busy_o;
  end

  a_event_busy: assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_event_o.valid |-> busy_past_q[err_event_o.job]);

  a_turn_wait_moving: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (turn_wait_q != '0) |-> $past(any_mover));

  a_turn_wait_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (turn_wait_q & ~$past(turn_ready)) == '0);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
