// =============================================================================
// vz_aut.sv : automorphism unit, one row read and one written per cycle
// =============================================================================

// Each granted row passes at fixed latency through two permutation networks,
// one carrying the words and one their residues modulo 127 under separate
// control, and lands in the output buffer, from which it is written. Row
// sideband and error sources are aligned here by their cycle after the read
// grant (see the timing in vz_aut_pkg).
module vz_aut
  import vz_pkg::*;
  import vz_aut_pkg::*;
#(
  parameter vz_cfg_t Cfg = VzDefaultCfg
) (
  input logic clk_i,
  input logic rst_ni,

  // steps and progress
  input  step_cmd_t               step_cmd_i,
  input  logic                    step_valid_i,
  output logic                    step_ready_o,
  output unit_prog_t              unit_prog_o,
  output prog_query_t             prog_query_o,
  input  logic        [LimbW-1:0] prog_count_i,
  output mod_rd_req_t             mod_rd_req_o,
  // a permutation needs no modulus
  /* verilator lint_off UNUSEDSIGNAL */
  input  mod_rd_rsp_t             mod_rd_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // job state and errors
  input  logic       [NumJobs-1:0] abort_mask_i,
  output logic       [NumJobs-1:0] busy_o,
  output err_event_t               err_event_o,

  // scratchpad clients
  output spad_rd_req_t spad_rd_req_o,
  input  logic         spad_rd_gnt_i,
  input  spad_rd_rsp_t spad_rd_rsp_i,
  output spad_wr_req_t spad_wr_req_o,
  input  logic         spad_wr_gnt_i
);

  if (Cfg.LogNMin < ColW + 1 || Cfg.LogNMax > LogNMax) begin : gen_size_check
    $error("vz_aut: rows of 128 words need N between 2^8 and 2^16");
  end

  if (NetStages != 8 || $countones(
      WordRegAfter
    ) != NetStages || $countones(
      ResRegAfter
    ) + ResAt - RspAt != NetStages) begin : gen_net_check
    $error("vz_aut: the word and residue networks do not end in one cycle");
  end

  assign mod_rd_req_o = '0;

  // ===========================================================================
  // Control
  // ===========================================================================

  ctx_t [ NumCtx-1:0] ctx;
  logic [ NumCtx-1:0] ctx_live;
  logic [ NumCtx-1:0] ctx_ready;
  logic [ NumCtx-1:0] ctx_dead;
  logic [ NumCtx-1:0] ctx_dead_next;
  logic [ NumCtx-1:0] ctx_clear;
  logic [ NumCtx-1:0] ctx_free;
  logic [NumJobs-1:0] abort;

  vz_aut_ctrl u_ctrl (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .step_cmd_i     (step_cmd_i),
    .step_valid_i   (step_valid_i),
    .step_ready_o   (step_ready_o),
    .prog_query_o   (prog_query_o),
    .prog_count_i   (prog_count_i),
    .abort_mask_i   (abort_mask_i),
    .abort_o        (abort),
    .busy_o         (busy_o),
    .ctx_o          (ctx),
    .ctx_live_o     (ctx_live),
    .ctx_ready_o    (ctx_ready),
    .ctx_dead_o     (ctx_dead),
    .ctx_dead_next_o(ctx_dead_next),
    .ctx_clear_o    (ctx_clear),
    .ctx_free_i     (ctx_free)
  );

  // ===========================================================================
  // Read issue and residue control
  // ===========================================================================

  logic [NumCtx-1:0] issue_done;
  logic [NumCtx-1:0] ctx_idle;
  logic              load;
  logic              walk_end;
  logic [  CtxW-1:0] ptr;
  logic              wr_pop;
  logic [  CtxW-1:0] wr_pop_ctx;
  logic              gnt_valid;
  tag_t              gnt_tag;
  sel_t              gnt_word_sel;
  sel_t              gnt_res_sel;

  vz_aut_issue u_issue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ctx_i        (ctx),
    .ctx_ready_i  (ctx_ready),
    .ctx_dead_i   (ctx_dead),
    .issue_done_o (issue_done),
    .ctx_idle_o   (ctx_idle),
    .start_o      (unit_prog_o.start),
    .load_o       (load),
    .walk_end_o   (walk_end),
    .ptr_o        (ptr),
    .wr_pop_i     (wr_pop),
    .wr_pop_ctx_i (wr_pop_ctx),
    .spad_rd_req_o(spad_rd_req_o),
    .spad_rd_gnt_i(spad_rd_gnt_i),
    .gnt_valid_o  (gnt_valid),
    .gnt_tag_o    (gnt_tag),
    .gnt_sel_o    (gnt_word_sel)
  );

  vz_aut_rctl u_rctl (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .ctx_i     (ctx),
    .ptr_i     (ptr),
    .load_i    (load),
    .walk_end_i(walk_end),
    .sel_o     (gnt_res_sel)
  );

  // ===========================================================================
  // Row sideband, by cycle after the grant
  // ===========================================================================

  // tag_d[d] holds the row granted d cycles ago
  logic valid_d   [1:PushAt];
  tag_t tag_d     [1:PushAt];
  sel_t word_sel_d[ 1:RspAt];
  sel_t res_sel_d [ 1:ResAt];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned d = 1; d <= PushAt; d++) begin
        valid_d[d] <= 1'b0;
      end
    end else begin
      valid_d[1] <= gnt_valid;
      for (int unsigned d = 2; d <= PushAt; d++) begin
        valid_d[d] <= valid_d[d-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tag_d[1]      <= gnt_tag;
    word_sel_d[1] <= gnt_word_sel;
    res_sel_d[1]  <= gnt_res_sel;
    for (int unsigned d = 2; d <= PushAt; d++) begin
      tag_d[d] <= tag_d[d-1];
    end
    for (int unsigned d = 2; d <= RspAt; d++) begin
      word_sel_d[d] <= word_sel_d[d-1];
    end
    for (int unsigned d = 2; d <= ResAt; d++) begin
      res_sel_d[d] <= res_sel_d[d-1];
    end
  end

  // ===========================================================================
  // Read data and residues
  // ===========================================================================

  // lane t of both networks holds column rev(t) of the row
  logic [   Lanes-1:0][WordW-1:0] rd_lane;
  logic [   Lanes-1:0][ ResW-1:0] res_lane_q;
  logic                           res_valid_q;
  logic                           poison_q;
  logic [    CtxW-1:0]            poison_ctx_q;
  logic [SpadRowW-1:0]            poison_row_q;

  for (genvar t = 0; t < Lanes; t++) begin : gen_rd_lane
    assign rd_lane[t] = spad_rd_rsp_i.data[rev_col(ColW'(t))];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      poison_q    <= 1'b0;
    end else begin
      res_valid_q <= spad_rd_rsp_i.valid;
      poison_q    <= spad_rd_rsp_i.valid && (|spad_rd_rsp_i.poison);
    end
  end

  always_ff @(posedge clk_i) begin
    poison_ctx_q <= tag_d[RspAt].ctx;
    poison_row_q <= tag_d[RspAt].rd_row;
    if (spad_rd_rsp_i.valid) begin
      for (int unsigned t = 0; t < Lanes; t++) begin
        res_lane_q[t] <= vz_res127(rd_lane[t]);
      end
    end
  end

  // ===========================================================================
  // Permutation networks
  // ===========================================================================

  logic                        word_valid;
  logic [Lanes-1:0][WordW-1:0] word_lane;
  logic                        res_valid;
  logic [Lanes-1:0][ ResW-1:0] res_lane;

  vz_aut_net #(
    .Width   (WordW),
    .Levels  (WordLevels),
    .RegAfter(WordRegAfter)
  ) u_word_net (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(spad_rd_rsp_i.valid),
    .data_i (rd_lane),
    .sel_i  (word_sel_d[RspAt]),
    .valid_o(word_valid),
    .data_o (word_lane)
  );

  vz_aut_net #(
    .Width   (ResW),
    .Levels  (ResLevels),
    .RegAfter(ResRegAfter)
  ) u_res_net (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(res_valid_q),
    .data_i (res_lane_q),
    .sel_i  (res_sel_d[ResAt]),
    .valid_o(res_valid),
    .data_o (res_lane)
  );

  // ===========================================================================
  // Output buffer and writes
  // ===========================================================================

  logic     [Lanes-1:0][WordW-1:0] push_data;
  logic     [Lanes-1:0][ ResW-1:0] push_res;
  logic                            wr_valid;
  logic     [Lanes-1:0][WordW-1:0] wr_data;
  ctx_err_t                        wr_err;

  for (genvar b = 0; b < Lanes; b++) begin : gen_push_bank
    assign push_data[b] = word_lane[rev_col(ColW'(b))];
    assign push_res[b]  = res_lane[rev_col(ColW'(b))];
  end

  vz_aut_obuf u_obuf (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_valid_i   (word_valid),
    .push_ctx_i     (tag_d[PushAt].ctx),
    .push_row_i     (tag_d[PushAt].wr_row),
    .push_data_i    (push_data),
    .push_res_i     (push_res),
    .ctx_dead_i     (ctx_dead),
    .ctx_dead_next_i(ctx_dead_next),
    .spad_wr_req_o  (spad_wr_req_o),
    .spad_wr_gnt_i  (spad_wr_gnt_i),
    .pop_o          (wr_pop),
    .pop_ctx_o      (wr_pop_ctx),
    .wr_valid_o     (wr_valid),
    .wr_data_o      (wr_data),
    .err_o          (wr_err)
  );

  // ===========================================================================
  // Sum check
  // ===========================================================================

  logic                  chk_valid;
  logic     [  CtxW-1:0] chk_ctx;
  logic     [NumCtx-1:0] sum_busy;
  logic                  sum_done;
  ctx_err_t              sum_err;

  vz_aut_sum u_sum (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (ctx_clear),
    .rd_valid_i (spad_rd_rsp_i.valid),
    .rd_ctx_i   (tag_d[RspAt].ctx),
    .rd_data_i  (spad_rd_rsp_i.data),
    .wr_valid_i (wr_valid),
    .wr_ctx_i   (wr_pop_ctx),
    .wr_data_i  (wr_data),
    .chk_valid_i(chk_valid),
    .chk_ctx_i  (chk_ctx),
    .busy_o     (sum_busy),
    .done_o     (sum_done),
    .err_o      (sum_err)
  );

  // ===========================================================================
  // Errors
  // ===========================================================================

  ctx_err_t [NumSources-1:0] err_src;
  logic     [    NumCtx-1:0] has_err;
  logic     [    NumCtx-1:0] settled;

  always_comb begin
    err_src = '0;

    err_src[0].valid  = poison_q;
    err_src[0].ctx    = poison_ctx_q;
    err_src[0].cause  = CauseSpadDed;
    err_src[0].detail = {8'(SrcRead), 41'b0, poison_row_q};

    err_src[1] = wr_err;
    err_src[2] = sum_err;
  end

  vz_err_capture #(
    .NumCtx     (NumCtx),
    .NumSources (NumSources),
    .ctx_t      (ctx_t),
    .ctx_err_t  (ctx_err_t)
  ) u_err (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .src_i      (err_src),
    .clear_i    (ctx_clear),
    .ctx_i      (ctx),
    .abort_i    (abort),
    .err_event_o(err_event_o),
    .has_err_o  (has_err),
    .settled_o  (settled)
  );

  // ===========================================================================
  // Limb completion
  // ===========================================================================

  vz_aut_retire u_retire (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ctx_i       (ctx),
    .ctx_live_i  (ctx_live),
    .ctx_dead_i  (ctx_dead),
    .issue_done_i(issue_done),
    .idle_i      (ctx_idle),
    .has_err_i   (has_err),
    .settled_i   (settled),
    .chk_valid_o (chk_valid),
    .chk_ctx_o   (chk_ctx),
    .sum_busy_i  (sum_busy),
    .sum_done_i  (sum_done),
    .sum_fail_i  (sum_err.valid),
    .limb_o      (unit_prog_o.limb),
    .free_o      (ctx_free)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_rsp_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_rd_rsp_i.valid == valid_d[RspAt]);

  a_nets_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (word_valid == valid_d[PushAt]) && (res_valid == valid_d[PushAt]));

  a_busy_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {busy_o, step_ready_o, unit_prog_o.start.valid, unit_prog_o.limb.valid, err_event_o.valid}
  ));

  // cycles since each job's abort, saturating
  localparam int unsigned AbortBound = 64;
  localparam int unsigned AgeW = $clog2(AbortBound) + 1;

  logic [AgeW-1:0] abort_age[NumJobs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned j = 0; j < NumJobs; j++) begin
        abort_age[j] <= '0;
      end
    end else begin
      for (int unsigned j = 0; j < NumJobs; j++) begin
        if (!abort_mask_i[j]) begin
          abort_age[j] <= '0;
        end else if (abort_age[j] != '1) begin
          abort_age[j] <= abort_age[j] + 1'b1;
        end
      end
    end
  end

  a_abort_read_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_rd_req_o.valid |-> (32'(abort_age[ctx[gnt_tag.ctx].job]) < AbortBound));

  a_abort_write_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_wr_req_o.valid |-> (32'(abort_age[ctx[wr_pop_ctx].job]) < AbortBound));

  a_full_read_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_rd_req_o.valid |-> (&spad_rd_req_o.en));

  a_full_write_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_wr_req_o.valid |-> (&spad_wr_req_o.en));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
