// =============================================================================
// vz_load_port.sv : one AXI read manager with trackers and skid buffer
// =============================================================================

module vz_load_port
  import vz_pkg::*;
  import vz_load_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   run_i,

  // bursts
  input  logic                   burst_valid_i,
  output logic                   burst_ready_o,
  input  load_trk_t              burst_trk_i,
  input  logic [BeatAddrW-1:0]   burst_addr_i,
  input  logic                   burst_single_i,
  output logic [TrkFreeW-1:0]    trk_free_o,
  output logic [ArqCntW-1:0]     arq_free_o,

  // job state
  input  logic [NumJobs-1:0]     abort_i,

  // AXI read channels
  output axi_ax_t                ar_o,
  output logic                   ar_valid_o,
  input  logic                   ar_ready_i,
  input  axi_r_t                 r_i,
  input  logic                   r_valid_i,
  output logic                   r_ready_o,

  // tracker releases
  output logic                   skip_free_o,
  output logic [StreamW-1:0]     skip_stream_o,
  output logic                   last_free_o,
  output logic [StreamW-1:0]     last_stream_o,

  // accepted beats
  output load_sum_in_t           sum_o,
  output load_trl_t              trl_o,
  output load_err_t              err_o,
  output load_side_t             side_o,

  // skid buffer, any two entries leave per cycle
  output logic       [SkidDepth-1:0]                skid_valid_o,
  output load_beat_t [SkidDepth-1:0]                skid_beat_o,
  output logic       [SkidDepth-1:0][SkidDepth-1:0] skid_older_o,
  input  logic       [SkidDepth-1:0]                skid_take_i
);

  typedef struct packed {
    axi_ax_t            ar;
    logic               desc;
    logic [JobW-1:0]    job;
    logic [StreamW-1:0] stream;
  } ar_entry_t;

  typedef struct packed {
    load_trk_t            trk;
    logic [BeatAddrW-1:0] addr;
  } trk_entry_t;

  // ===========================================================================
  // Tracker allocation
  // ===========================================================================

  logic [NumTrk-1:0] trk_valid_q;
  logic [NumTrk-1:0] trk_set;
  logic [NumTrk-1:0] trk_clr;
  logic              trk_any_free;
  logic [TrkW-1:0]   trk_free_idx;
  logic              alloc;
  logic              arq_in_ready;
  logic [ArqCntW-1:0] arq_count;
  ar_entry_t         arq_in;

  always_comb begin
    trk_any_free = 1'b0;
    trk_free_idx = '0;
    for (int unsigned i = 0; i < NumTrk; i++) begin
      if (!trk_any_free && !trk_valid_q[i]) begin
        trk_any_free = 1'b1;
        trk_free_idx = TrkW'(i);
      end
    end
  end

  assign burst_ready_o = trk_any_free && arq_in_ready;
  assign alloc         = burst_valid_i && burst_ready_o;

  always_comb begin
    arq_in          = '0;
    arq_in.ar.id    = trk_free_idx;
    arq_in.ar.addr  = {burst_addr_i, 6'b0};
    arq_in.ar.len   = burst_single_i ? 8'd0 : 8'(BurstBeats - 1);
    arq_in.ar.size  = AxiSize64;
    arq_in.ar.burst = AxiIncr;
    arq_in.desc     = (burst_trk_i.kind == KindDesc);
    arq_in.job      = burst_trk_i.job;
    arq_in.stream   = burst_trk_i.stream;
  end

  // ===========================================================================
  // AR queue and output register
  // ===========================================================================

  // A queued AR of an aborted job is dropped before it is presented. Once
  // presented it stays until accepted, as AXI requires.
  logic      arq_valid;
  ar_entry_t arq_head;
  logic      arq_pop;
  logic      head_skip;
  logic      head_load;
  axi_ax_t   ar_q;
  logic      ar_valid_q;

  vz_fifo #(
    .Depth  (ArqDepth),
    .data_t (ar_entry_t)
  ) u_ar_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (alloc),
    .in_ready_o  (arq_in_ready),
    .in_data_i   (arq_in),
    .out_valid_o (arq_valid),
    .out_ready_i (arq_pop),
    .out_data_o  (arq_head),
    .count_o     (arq_count)
  );

  assign head_skip = arq_valid && !arq_head.desc && abort_i[arq_head.job];
  assign head_load = arq_valid && !head_skip && (!ar_valid_q || ar_ready_i);
  assign arq_pop   = head_skip || head_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_q       <= '0;
      ar_valid_q <= 1'b0;
    end else if (head_load) begin
      ar_q       <= arq_head.ar;
      ar_valid_q <= 1'b1;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign ar_o          = ar_q;
  assign ar_valid_o    = ar_valid_q;
  assign skip_free_o   = head_skip;
  assign skip_stream_o = arq_head.stream;

  // ===========================================================================
  // Tracker table
  // ===========================================================================

  // The burst fields and its address share one table, which is large enough
  // to be built from a register-file macro instead of flops.
  logic                            r_accept;
  logic [NumTrk-1:0][BeatIdxW-1:0] beat_cnt_q;
  trk_entry_t                      trk_wr_data;
  trk_entry_t                      trk_rd_data;
  logic [BeatAddrW-1:0]            addr_rd_data;

  assign trk_wr_data = '{trk: burst_trk_i, addr: burst_addr_i};

  vz_ram_1r1w #(
    .Depth (NumTrk),
    .Width ($bits(trk_entry_t))
  ) u_trk_ram (
    .clk_i     (clk_i),
    .wr_en_i   (alloc),
    .wr_addr_i (trk_free_idx),
    .wr_data_i (trk_wr_data),
    .rd_en_i   (r_accept),
    .rd_addr_i (r_i.id),
    .rd_data_o (trk_rd_data)
  );

  assign addr_rd_data = trk_rd_data.addr;

  // ===========================================================================
  // R acceptance
  // ===========================================================================

  logic [SkidCntW-1:0] skid_total;
  logic                s1_valid_q;
  axi_r_t              s1_r_q;
  logic [BeatIdxW-1:0] s1_beat_q;

  // the beat in the acceptance register counts as held by the skid buffer
  assign r_ready_o  = run_i && ((32'(skid_total) + 32'(s1_valid_q)) < SkidDepth);
  assign r_accept   = r_valid_i && r_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_cnt_q <= '0;
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= r_accept;
      if (r_accept) begin
        beat_cnt_q[r_i.id] <= r_i.last ? '0 : beat_cnt_q[r_i.id] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_accept) begin
      s1_r_q    <= r_i;
      s1_beat_q <= beat_cnt_q[r_i.id];
    end
  end

  // ===========================================================================
  // Beat dispatch
  // ===========================================================================

  load_trk_t           trk;
  logic                is_desc;
  logic                is_limb;
  logic                is_key;
  logic                is_side;
  logic                discard;
  logic                resp_err;
  logic                push;
  logic [RelAddrW-1:0] rel;
  // the low bank bits equal the word index inside the beat
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BankW-1:0]    bank;
  /* verilator lint_on UNUSEDSIGNAL */
  load_beat_t          beat;

  assign trk      = trk_rd_data.trk;
  assign is_desc  = (trk.kind == KindDesc);
  assign is_limb  = (trk.stream < StreamW'(NumCtx));
  assign is_key   = (trk.stream == StreamW'(KeyStream));
  assign is_side  = is_key || (trk.stream == StreamW'(ConstStream));
  assign discard  = !is_desc && abort_i[trk.job];
  // EXOKAY is never expected from a plain read, so it counts as SLVERR
  assign resp_err = (s1_r_q.resp != AxiRespOkay);
  // constant beats leave through the side output only
  assign push     = s1_valid_q && (is_desc || ((trk.kind == KindData) && !discard &&
                                               (is_limb || is_key)));

  assign rel  = {trk.blk, s1_beat_q, 4'h0};
  assign bank = vz_skew_bank(rel);

  always_comb begin
    beat       = '0;
    beat.desc  = is_desc;
    beat.group = bank[BankW-1:BankW-GroupW];
    beat.row   = vz_spad_row(trk.page, rel);
    beat.entry = is_key ? {1'b1, trk.burst[KeySlotW-1:0]}
                        : WrTagW'({trk.stream[CtxW-1:0], trk.limb[WinW-1:0]});
    beat.slot  = trk.slot;
    beat.beat  = s1_beat_q;
    beat.err   = resp_err;
    beat.data  = s1_r_q.data;
  end

  always_comb begin
    sum_o       = '0;
    sum_o.valid = s1_valid_q && (trk.kind == KindData) && !discard && is_limb;
    sum_o.entry = {trk.stream[CtxW-1:0], trk.limb[WinW-1:0]};
    sum_o.pos   = {trk.burst, s1_beat_q};
    sum_o.data  = s1_r_q.data;
  end

  always_comb begin
    trl_o           = '0;
    trl_o.valid     = s1_valid_q && (trk.kind == KindTrailer) && !discard && is_limb;
    trl_o.entry     = {trk.stream[CtxW-1:0], trk.limb[WinW-1:0]};
    trl_o.checksum  = s1_r_q.data[WordW-1:0];
    trl_o.mod_index = s1_r_q.data[WordW+:ModIdxW];
    trl_o.log_n     = s1_r_q.data[WordW+8+:LogNW];
  end

  always_comb begin
    err_o         = '0;
    err_o.valid   = s1_valid_q && resp_err && !is_desc && !discard;
    err_o.stream  = trk.stream;
    err_o.attempt = trk.attempt;
    err_o.cause   = (s1_r_q.resp == AxiRespDecErr) ? CauseReadDecErr : CauseReadSlvErr;
    err_o.limb    = trk.limb;
    err_o.detail  = 64'({addr_rd_data + BeatAddrW'(s1_beat_q), 6'b0});
  end

  always_comb begin
    side_o        = '0;
    side_o.valid  = s1_valid_q && is_side && !discard;
    side_o.stream = trk.stream;
    side_o.kind   = trk.kind;
    side_o.limb   = trk.limb;
    side_o.burst  = trk.burst;
    side_o.beat   = s1_beat_q;
    side_o.err    = resp_err;
    side_o.data   = s1_r_q.data;
  end

  assign last_free_o   = s1_valid_q && s1_r_q.last;
  assign last_stream_o = trk.stream;

  // ===========================================================================
  // Tracker state
  // ===========================================================================

  always_comb begin
    trk_set = '0;
    trk_clr = '0;
    if (alloc) begin
      trk_set[trk_free_idx] = 1'b1;
    end
    if (head_skip) begin
      trk_clr[arq_head.ar.id] = 1'b1;
    end
    if (last_free_o) begin
      trk_clr[s1_r_q.id] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_valid_q <= '0;
    end else begin
      trk_valid_q <= (trk_valid_q & ~trk_clr) | trk_set;
    end
  end

  // free trackers and AR queue entries, for the port choice upstream
  logic [TrkFreeW-1:0] trk_free_q;
  logic [1:0]          trk_frees;

  assign trk_frees = 2'(head_skip) + 2'(last_free_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_free_q <= TrkFreeW'(NumTrk);
    end else begin
      trk_free_q <= trk_free_q - TrkFreeW'(alloc) + TrkFreeW'(trk_frees);
    end
  end

  assign trk_free_o = trk_free_q;
  assign arq_free_o = ArqCntW'(ArqDepth) - arq_count;

  // ===========================================================================
  // Skid buffer
  // ===========================================================================

  // Eight entries with an age matrix: older_q[i][j] is set while entry i
  // arrived before entry j. A beat enters the lowest free entry, and the
  // write client may take any two entries in one cycle.
  logic       [SkidDepth-1:0]                skid_valid_q;
  load_beat_t [SkidDepth-1:0]                skid_beat_q;
  logic       [SkidDepth-1:0][SkidDepth-1:0] older_q;
  logic       [SkidDepth-1:0]                skid_put;

  always_comb begin
    skid_put = '0;
    for (int e = SkidDepth - 1; e >= 0; e--) begin
      if (!skid_valid_q[e]) begin
        skid_put    = '0;
        skid_put[e] = push;
      end
    end
  end

  always_comb begin
    skid_total = '0;
    for (int e = 0; e < SkidDepth; e++) begin
      skid_total = skid_total + SkidCntW'(skid_valid_q[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= '0;
      older_q      <= '0;
    end else begin
      skid_valid_q <= (skid_valid_q & ~skid_take_i) | skid_put;
      for (int e = 0; e < SkidDepth; e++) begin
        if (skid_put[e]) begin
          for (int o = 0; o < SkidDepth; o++) begin
            older_q[o][e] <= (o != e);
            older_q[e][o] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < SkidDepth; e++) begin
      if (skid_put[e]) begin
        skid_beat_q[e] <= beat;
      end
    end
  end

  assign skid_valid_o = skid_valid_q;
  assign skid_beat_o  = skid_beat_q;
  assign skid_older_o = older_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_ctrl_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({burst_valid_i, ar_ready_i, r_valid_i, skid_take_i}));

  a_ar_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_o));

  a_burst_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_i |-> burst_ready_o);

  a_trk_free_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(trk_free_q) == NumTrk - $countones(trk_valid_q));

  a_trk_no_double_alloc: assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc |-> !trk_valid_q[trk_free_idx]);

  a_r_id_live: assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_accept |-> trk_valid_q[r_i.id]);

  a_r_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_i |-> !$isunknown({r_i.id, r_i.last, r_i.resp}));

  a_beat_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q |-> (s1_r_q.last == ((trk.kind == KindTrailer) ? (s1_beat_q == '0)
                                                             : (s1_beat_q == '1))));

  a_skid_no_overflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> (skid_put != '0));

  a_take_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((skid_take_i & ~skid_valid_q) == '0) && ($countones(skid_take_i) <= 2));

  for (genvar e = 0; e < SkidDepth; e++) begin : gen_age_check
    for (genvar o = e + 1; o < SkidDepth; o++) begin : gen_pair
      a_age_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
        skid_valid_q[e] && skid_valid_q[o] |-> older_q[e][o] != older_q[o][e]);
    end
  end

  a_rready_only_full: assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_i && !r_ready_o |-> (32'(skid_total) + 32'(s1_valid_q)) >= SkidDepth);

  a_no_ar_in_reset: assert property (@(posedge clk_i)
    !rst_ni |-> !ar_valid_o && !r_ready_o);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
