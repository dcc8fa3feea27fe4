// =============================================================================
// vz_load.sv : load engine, AXI read managers and scratchpad writes
// =============================================================================

module vz_load
  import vz_pkg::*;
  import vz_load_pkg::*;
#(
  parameter vz_cfg_t     Cfg           = VzDefaultCfg,
  // longest wait of a presented beat that the scratchpad allows
  parameter int unsigned XferWaitBound = SpadYieldAfter + 1
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // steps and progress
  // the write window fields belong to the store engine
  /* verilator lint_off UNUSEDSIGNAL */
  input  step_cmd_t                   step_cmd_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                        step_valid_i,
  output logic                        step_ready_o,
  output unit_prog_t                  unit_prog_o,
  output prog_query_t                 prog_query_o,
  input  logic [LimbW-1:0]            prog_count_i,
  output mod_rd_req_t                 mod_rd_req_o,
  input  mod_rd_rsp_t                 mod_rd_rsp_i,

  // job state and errors
  input  logic [NumJobs-1:0]          abort_mask_i,
  output logic [NumJobs-1:0]          busy_o,
  output err_event_t                  err_event_o,

  // descriptor fetch
  input  desc_req_t                   desc_req_i,
  output logic                        desc_req_ready_o,
  output desc_beat_t                  desc_beat_o,

  // key stream and constant blocks
  input  key_req_t                    key_req_i,
  output logic                        key_req_ready_o,
  output key_stat_t                   key_stat_o,
  input  key_rel_t                    key_rel_i,
  input  const_req_t  [NumConstDst-1:0] const_req_i,
  output logic        [NumConstDst-1:0] const_req_ready_o,
  output const_beat_t [NumConstDst-1:0] const_beat_o,

  // scratchpad write client, one grant per group
  output spad_wr_req_t                spad_wr_req_o,
  input  logic [NumGroups-1:0]        spad_wr_gnt_i,
  output logic [NumJobs-1:0]          xfer_refused_o,

  // AXI read channels
  output axi_ax_t [AxiPorts-1:0]      ar_o,
  output logic    [AxiPorts-1:0]      ar_valid_o,
  input  logic    [AxiPorts-1:0]      ar_ready_i,
  input  axi_r_t  [AxiPorts-1:0]      r_i,
  input  logic    [AxiPorts-1:0]      r_valid_i,
  output logic    [AxiPorts-1:0]      r_ready_o
);

  if ((Cfg.AxiPorts != AxiPorts) || (Cfg.AxiMaxReads != NumTrk) || (Cfg.AxiIdWidth != AxiIdW) ||
      (Cfg.AxiDataWidth != AxiDataW) || (Cfg.AxiAddrWidth != AxiAddrW) ||
      (Cfg.NumJobs != NumJobs)) begin : gen_cfg_check
    $error("vz_load: configuration differs from the package sizes");
  end

  // ===========================================================================
  // Reset and job state
  // ===========================================================================

  // no port takes a transfer until the first cycle out of reset
  logic               run_q;
  logic [NumJobs-1:0] abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      abort_q <= '0;
    end else begin
      run_q   <= 1'b1;
      abort_q <= abort_mask_i;
    end
  end

  // ===========================================================================
  // LOAD steps
  // ===========================================================================

  logic       [NumCtx-1:0]               ctx_take;
  logic       [NumCtx-1:0]               ctx_idle;
  load_step_t [NumCtx-1:0]               ctx_step;
  logic       [NumCtx-1:0]               ctx_drop;
  logic       [NumJobs-1:0]              queue_busy;
  logic       [NumErrCtx-1:0]            err_halt;
  logic       [NumErrCtx-1:0]            err_idle;
  load_err_t                             key_err;
  load_err_t                             const_err;
  logic       [NumErrCtx-1:0]            err_take;
  load_tag_t  [NumErrCtx-1:0]            err_tag;
  logic       [NumCtx-1:0]               open_req;
  logic       [NumCtx-1:0][ModIdxW-1:0]  open_mod;
  logic       [NumCtx-1:0][LimbW-1:0]    open_limb;
  logic       [NumCtx-1:0]               open_gnt;
  logic       [NumCtx-1:0]               open_done;
  logic       [NumStreams-1:0]           breq_valid;
  load_breq_t [NumStreams-1:0]           breq;
  logic       [NumStreams-1:0][AxiPorts-1:0] breq_ports;
  logic       [NumStreams-1:0]           bsel;
  logic       [$clog2(AxiPorts)-1:0]     bsel_port;
  logic       [NumStreams-1:0]           bdrop;
  // the descriptor stream keeps no tracker count of its own
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NumStreams-1:0]           bpending;
  logic       [NumStreams-1:0]           balloc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [NumErrCtx-1:0][3:0]       trk_dec;
  logic       [AxiPorts-1:0][1:0]        key_free;
  logic       [AxiPorts-1:0]             key_share;
  logic       [NumCtx-1:0]               limb_quiet;
  logic       [NumEntries-1:0]           entry_ready;
  logic       [NumEntries-1:0]           entry_passed;
  logic                                  red_go;
  logic       [EntryW-1:0]               red_entry;
  logic                                  red_ready;
  logic                                  free;
  logic       [EntryW-1:0]               free_entry;

  vz_load_steps u_steps (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .run_i          (run_q),
    .step_cmd_i     (step_cmd_i),
    .step_valid_i   (step_valid_i),
    .step_ready_o   (step_ready_o),
    .unit_prog_o    (unit_prog_o),
    .prog_query_o   (prog_query_o),
    .prog_count_i   (prog_count_i),
    .abort_i        (abort_q),
    .busy_o         (queue_busy),
    .take_o         (ctx_take),
    .idle_o         (ctx_idle),
    .step_o         (ctx_step),
    .halt_i         (err_halt[NumCtx-1:0]),
    .quiet_i        (limb_quiet),
    .pending_i      (bpending[NumCtx-1:0]),
    .drop_o         (ctx_drop),
    .open_req_o     (open_req),
    .open_mod_o     (open_mod),
    .open_limb_o    (open_limb),
    .open_gnt_i     (open_gnt),
    .open_done_i    (open_done),
    .breq_valid_o   (breq_valid[NumCtx-1:0]),
    .breq_o         (breq[NumCtx-1:0]),
    .bsel_i         (bsel[NumCtx-1:0]),
    .trk_inc_i      (balloc[NumCtx-1:0]),
    .trk_dec_i      (trk_dec[NumCtx-1:0]),
    .entry_ready_i  (entry_ready),
    .entry_passed_i (entry_passed),
    .red_ready_i    (red_ready),
    .red_go_o       (red_go),
    .red_entry_o    (red_entry),
    .free_o         (free),
    .free_entry_o   (free_entry)
  );

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx_tag
    assign bdrop[c]      = ctx_drop[c];
    assign breq_ports[c] = '1;
    assign err_take[c]   = ctx_take[c];
    assign err_idle[c]   = ctx_idle[c];

    always_comb begin
      err_tag[c]             = '0;
      err_tag[c].job         = ctx_step[c].job;
      err_tag[c].attempt     = ctx_step[c].attempt;
      err_tag[c].step        = ctx_step[c].step;
      err_tag[c].queue_index = ctx_step[c].queue_index;
    end
  end

  // ===========================================================================
  // Descriptor fetch context
  // ===========================================================================

  logic                  desc_pend_q;
  logic [FetchSlotW-1:0] desc_slot_q;
  logic [AxiAddrW-1:0]   desc_addr_q;
  logic                  desc_accept;

  assign desc_req_ready_o = run_q && !desc_pend_q;
  assign desc_accept      = desc_req_i.valid && desc_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_pend_q <= 1'b0;
    end else if (desc_accept) begin
      desc_pend_q <= 1'b1;
    end else if (bsel[DescStream]) begin
      desc_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_accept) begin
      desc_slot_q <= desc_req_i.slot;
      desc_addr_q <= desc_req_i.addr;
    end
  end

  always_comb begin
    breq[DescStream]          = '0;
    breq[DescStream].kind     = KindDesc;
    breq[DescStream].mem_base = MemAguW'(desc_addr_q);
    breq[DescStream].slot     = desc_slot_q;
  end

  assign breq_valid[DescStream] = desc_pend_q;
  assign breq_ports[DescStream] = '1;
  assign bdrop[DescStream]      = 1'b0;

  // ===========================================================================
  // Read managers
  // ===========================================================================

  load_err_t     [AxiPorts-1:0]                               port_err;
  load_err_t                                                  gen_err;
  load_side_t    [AxiPorts-1:0]                               side;
  load_sum_in_t  [AxiPorts-1:0]                               sum_in;
  load_trl_t     [AxiPorts-1:0]                               trl;
  load_range_t   [AxiPorts-1:0]                               range_res;
  load_contrib_t [AxiPorts-1:0]                               contrib;
  logic          [AxiPorts-1:0][EntryW-1:0]                   q_entry;
  logic          [AxiPorts-1:0][WordW-1:0]                    q_word;
  logic          [AxiPorts-1:0][SkidDepth-1:0]                skid_valid;
  load_beat_t    [AxiPorts-1:0][SkidDepth-1:0]                skid_beat;
  logic          [AxiPorts-1:0][SkidDepth-1:0][SkidDepth-1:0] skid_older;
  logic          [AxiPorts-1:0][SkidDepth-1:0]                skid_take;

  vz_load_read u_read (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .run_i        (run_q),
    .abort_i      (abort_q),
    .breq_valid_i (breq_valid),
    .breq_i       (breq),
    .breq_ports_i (breq_ports),
    .bsel_o       (bsel),
    .bsel_port_o  (bsel_port),
    .bdrop_i      (bdrop),
    .bpending_o   (bpending),
    .balloc_o     (balloc),
    .trk_dec_o    (trk_dec),
    .key_free_o   (key_free),
    .key_share_o  (key_share),
    .gen_err_o    (gen_err),
    .port_err_o   (port_err),
    .side_o       (side),
    .sum_o        (sum_in),
    .trl_o        (trl),
    .q_word_i     (q_word),
    .range_o      (range_res),
    .contrib_o    (contrib),
    .skid_valid_o (skid_valid),
    .skid_beat_o  (skid_beat),
    .skid_older_o (skid_older),
    .skid_take_i  (skid_take),
    .ar_o         (ar_o),
    .ar_valid_o   (ar_valid_o),
    .ar_ready_i   (ar_ready_i),
    .r_i          (r_i),
    .r_valid_i    (r_valid_i),
    .r_ready_o    (r_ready_o)
  );

  for (genvar p = 0; p < AxiPorts; p++) begin : gen_q_entry
    assign q_entry[p] = sum_in[p].entry;
  end

  // ===========================================================================
  // Modulus lookups
  // ===========================================================================

  logic                               key_open_req;
  logic [ModIdxW-1:0]                 key_open_mod;
  logic [LimbW-1:0]                   key_open_limb;
  logic                               key_open_gnt;
  logic                               key_open_done;
  logic                               const_open_req;
  logic [ModIdxW-1:0]                 const_open_mod;
  logic                               const_open_gnt;
  logic                               const_open_done;
  logic                               answer_ctx;
  logic [CtxW-1:0]                    answer_index;
  logic [LimbW-1:0]                   answer_limb;
  logic [ModIdxW-1:0]                 answer_mod;
  logic [NumErrCtx-1:0][AttemptW-1:0] err_attempt;
  load_err_t                          mod_err;

  for (genvar s = 0; s < NumErrCtx; s++) begin : gen_err_attempt
    assign err_attempt[s] = err_tag[s].attempt;
  end

  vz_load_lookup u_lookup (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .open_req_i        (open_req),
    .open_mod_i        (open_mod),
    .open_limb_i       (open_limb),
    .open_gnt_o        (open_gnt),
    .open_done_o       (open_done),
    .key_open_req_i    (key_open_req),
    .key_open_mod_i    (key_open_mod),
    .key_open_limb_i   (key_open_limb),
    .key_open_gnt_o    (key_open_gnt),
    .key_open_done_o   (key_open_done),
    .const_open_req_i  (const_open_req),
    .const_open_mod_i  (const_open_mod),
    .const_open_gnt_o  (const_open_gnt),
    .const_open_done_o (const_open_done),
    .mod_rd_req_o      (mod_rd_req_o),
    .mod_rd_rsp_i      (mod_rd_rsp_i),
    .answer_ctx_o      (answer_ctx),
    .answer_index_o    (answer_index),
    .answer_limb_o     (answer_limb),
    .answer_mod_o      (answer_mod),
    .attempt_i         (err_attempt),
    .err_o             (mod_err)
  );

  // ===========================================================================
  // Limb table, reduction and scratchpad writes
  // ===========================================================================

  logic [AccW-1:0]                    red_acc;
  logic [WordW-1:0]                   red_q;
  logic [MuW-1:0]                     red_mu;
  logic [KW-1:0]                      red_k;
  logic                               res_valid;
  logic [EntryW-1:0]                  res_entry;
  logic [WordW-1:0]                   res_value;
  load_err_t                          verdict;
  load_err_t                          verdict_tagged;
  logic [NumGroups-1:0]               wr_valid;
  logic [NumGroups-1:0][WrTagW-1:0]   wr_tag;
  logic [NumGroups-1:0]               wr_limb;
  logic [NumGroups-1:0][EntryW-1:0]   wr_entry;
  logic [NumGroups-1:0]               wr_late;

  // key beats carry their landing slot instead of a limb entry
  for (genvar g = 0; g < NumGroups; g++) begin : gen_wr_split
    assign wr_limb[g]  = wr_valid[g] && !wr_tag[g][WrTagW-1];
    assign wr_entry[g] = wr_tag[g][EntryW-1:0];
  end

  vz_load_limbs u_limbs (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (ctx_take),
    .open_valid_i (answer_ctx),
    .open_entry_i ({answer_index, answer_limb[WinW-1:0]}),
    .open_limb_i  (answer_limb),
    .open_mod_i   (answer_mod),
    .open_log_n_i (ctx_step[answer_index].log_n),
    .open_rsp_i   (mod_rd_rsp_i.entry),
    .sum_i        (sum_in),
    .range_i      (range_res),
    .contrib_i    (contrib),
    .trl_i        (trl),
    .q_entry_i    (q_entry),
    .q_o          (q_word),
    .wr_valid_i   (wr_limb),
    .wr_entry_i   (wr_entry),
    .ready_o      (entry_ready),
    .red_go_i     (red_go),
    .red_entry_i  (red_entry),
    .red_acc_o    (red_acc),
    .red_q_o      (red_q),
    .red_mu_o     (red_mu),
    .red_k_o      (red_k),
    .res_valid_i  (res_valid),
    .res_entry_i  (res_entry),
    .res_value_i  (res_value),
    .passed_o     (entry_passed),
    .verdict_o    (verdict),
    .free_i       (free),
    .free_entry_i (free_entry),
    .quiet_o      (limb_quiet)
  );

  vz_csum_reduce #(
    .SumW (AccW),
    .TagW (EntryW)
  ) u_reduce (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (red_go),
    .in_ready_o  (red_ready),
    .in_tag_i    (red_entry),
    .in_sum_i    (red_acc),
    .in_q_i      (red_q),
    .in_mu_i     (red_mu),
    .in_k_i      (red_k),
    .out_valid_o (res_valid),
    .out_tag_o   (res_entry),
    .out_r_o     (res_value)
  );

  vz_load_spadwr #(
    .XferWaitBound (XferWaitBound)
  ) u_spadwr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .skid_valid_i  (skid_valid),
    .skid_beat_i   (skid_beat),
    .skid_older_i  (skid_older),
    .skid_take_o   (skid_take),
    .spad_wr_req_o (spad_wr_req_o),
    .spad_wr_gnt_i (spad_wr_gnt_i),
    .wr_valid_o    (wr_valid),
    .wr_entry_o    (wr_tag),
    .late_o        (wr_late),
    .desc_beat_o   (desc_beat_o)
  );

  // ===========================================================================
  // Beats waiting for the scratchpad, by job
  // ===========================================================================

  // A job waits on the scratchpad while a group head of it is presented and
  // refused or a beat of it sits in a skid buffer, queued behind other
  // tenants' beats. Neither counts once the group of the beat is late, so a
  // scratchpad that never grants lets the watchdog run out. The key stream's
  // job is held past the stream's end, because the status fields read zero
  // once it closes while its last beats may still wait in a group.
  logic [NumJobs-1:0] refused_d;
  logic [NumJobs-1:0] refused_q;
  logic [JobW-1:0]    key_job_q;

  function automatic logic [JobW-1:0] tag_job(input logic [WrTagW-1:0] tag);
    return tag[WrTagW-1] ? key_job_q : ctx_step[tag[EntryW-1:WinW]].job;
  endfunction

  always_comb begin
    refused_d = '0;
    for (int g = 0; g < NumGroups; g++) begin
      if (!wr_late[g]) begin
        if (spad_wr_req_o.en[g*BeatWords] && !spad_wr_gnt_i[g]) begin
          refused_d[tag_job(wr_tag[g])] = 1'b1;
        end
      end
    end
    for (int p = 0; p < AxiPorts; p++) begin
      for (int e = 0; e < SkidDepth; e++) begin
        if (skid_valid[p][e] && !skid_beat[p][e].desc && !wr_late[skid_beat[p][e].group]) begin
          refused_d[tag_job(skid_beat[p][e].entry)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
      key_job_q <= '0;
    end else begin
      refused_q <= refused_d;
      if (key_stat_o.valid) begin
        key_job_q <= key_stat_o.job;
      end
    end
  end

  assign xfer_refused_o = refused_q;

  always_comb begin
    verdict_tagged         = verdict;
    verdict_tagged.attempt = ctx_step[verdict.stream[CtxW-1:0]].attempt;
  end

  // ===========================================================================
  // Errors and busy
  // ===========================================================================

  vz_load_err u_err (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .gen_err_i   (gen_err),
    .port_err_i  (port_err),
    .mod_err_i   (mod_err),
    .verdict_i   (verdict_tagged),
    .key_err_i   (key_err),
    .const_err_i (const_err),
    .tag_i       (err_tag),
    .take_i      (err_take),
    .halt_o      (err_halt),
    .abort_i     (abort_q),
    .busy_i      (busy_o),
    .err_event_o (err_event_o)
  );

  always_comb begin
    busy_o = queue_busy;
    for (int unsigned c = 0; c < NumErrCtx; c++) begin
      if (!err_idle[c]) begin
        busy_o[err_tag[c].job] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Key and constant contexts
  // ===========================================================================

  vz_load_key u_key (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .run_i           (run_q),
    .key_req_i       (key_req_i),
    .key_req_ready_o (key_req_ready_o),
    .key_stat_o      (key_stat_o),
    .key_rel_i       (key_rel_i),
    .abort_i         (abort_q),
    .halt_i          (err_halt[KeyStream]),
    .pending_i       (bpending[KeyStream]),
    .take_o          (err_take[KeyStream]),
    .idle_o          (err_idle[KeyStream]),
    .tag_o           (err_tag[KeyStream]),
    .drop_o          (bdrop[KeyStream]),
    .open_req_o      (key_open_req),
    .open_mod_o      (key_open_mod),
    .open_limb_o     (key_open_limb),
    .open_gnt_i      (key_open_gnt),
    .open_done_i     (key_open_done),
    .open_rsp_i      (mod_rd_rsp_i.entry),
    .breq_valid_o    (breq_valid[KeyStream]),
    .breq_o          (breq[KeyStream]),
    .breq_ports_o    (breq_ports[KeyStream]),
    .bsel_i          (bsel[KeyStream]),
    .bsel_port_i     (bsel_port),
    .port_share_i    (key_share),
    .trk_inc_i       (balloc[KeyStream]),
    .trk_dec_i       (trk_dec[KeyStream]),
    .port_free_i     (key_free),
    .side_i          (side),
    .wr_valid_i      (wr_valid),
    .wr_tag_i        (wr_tag),
    .err_o           (key_err)
  );

  vz_load_const u_const (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .run_i             (run_q),
    .const_req_i       (const_req_i),
    .const_req_ready_o (const_req_ready_o),
    .const_beat_o      (const_beat_o),
    .abort_i           (abort_q),
    .halt_i            (err_halt[ConstStream]),
    .pending_i         (bpending[ConstStream]),
    .take_o            (err_take[ConstStream]),
    .idle_o            (err_idle[ConstStream]),
    .tag_o             (err_tag[ConstStream]),
    .drop_o            (bdrop[ConstStream]),
    .open_req_o        (const_open_req),
    .open_mod_o        (const_open_mod),
    .open_gnt_i        (const_open_gnt),
    .open_done_i       (const_open_done),
    .open_rsp_i        (mod_rd_rsp_i.entry),
    .breq_valid_o      (breq_valid[ConstStream]),
    .breq_o            (breq[ConstStream]),
    .breq_ports_o      (breq_ports[ConstStream]),
    .bsel_i            (bsel[ConstStream]),
    .bsel_port_i       (bsel_port),
    .trk_inc_i         (balloc[ConstStream]),
    .trk_dec_i         (trk_dec[ConstStream]),
    .side_i            (side),
    .err_o             (const_err)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_inputs_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({step_valid_i, desc_req_i.valid, spad_wr_gnt_i, abort_mask_i, ar_ready_i,
                 r_valid_i}));

  // the descriptor stream has no job and is never dropped
  a_desc_not_dropped: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !bdrop[DescStream]);

  a_ready_low_in_reset: assert property (@(posedge clk_i)
    !rst_ni |-> !step_ready_o && !desc_req_ready_o);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
