// =============================================================================
// vz_load_const.sv : constant block context for two consumers
// =============================================================================

module vz_load_const
  import vz_pkg::*;
  import vz_load_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic                                 run_i,

  // block requests and beats, one consumer at a time
  input  const_req_t  [NumConstDst-1:0]        const_req_i,
  output logic        [NumConstDst-1:0]        const_req_ready_o,
  output const_beat_t [NumConstDst-1:0]        const_beat_o,

  // job state
  input  logic [NumJobs-1:0]                   abort_i,
  input  logic                                 halt_i,
  input  logic                                 pending_i,
  output logic                                 take_o,
  output logic                                 idle_o,
  output load_tag_t                            tag_o,
  output logic                                 drop_o,

  // modulus lookup
  output logic                                 open_req_o,
  output logic [ModIdxW-1:0]                   open_mod_o,
  input  logic                                 open_gnt_i,
  input  logic                                 open_done_i,
  // MAX_LOG_N and VALID were checked at validation
  /* verilator lint_off UNUSEDSIGNAL */
  input  mod_entry_t                           open_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // bursts
  output logic                                 breq_valid_o,
  output load_breq_t                           breq_o,
  output logic [AxiPorts-1:0]                  breq_ports_o,
  input  logic                                 bsel_i,
  input  logic [$clog2(AxiPorts)-1:0]          bsel_port_i,

  // trackers
  input  logic                                 trk_inc_i,
  input  logic [3:0]                           trk_dec_i,

  // beats of every port, whose limb and upper burst bits stay zero here
  /* verilator lint_off UNUSEDSIGNAL */
  input  load_side_t  [AxiPorts-1:0]           side_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // check failures
  output load_err_t                            err_o
);

  // verilog_format: off
  localparam int unsigned TrkCntW  = $clog2(AxiPorts * NumTrk + 1);
  localparam int unsigned DstW     = $clog2(NumConstDst);
  localparam int unsigned PendW    = 4;
  localparam int unsigned PortW    = $clog2(AxiPorts);
  localparam int unsigned BufCntW  = ConstBufW + 1;
  localparam logic [MemAguW-1:0] AddrSpace = MemAguW'(1) << AxiAddrW;
  // verilog_format: on

  typedef enum logic [1:0] {
    ConstIdle  = 2'd0,
    ConstRun   = 2'd1,
    ConstDrain = 2'd2
  } const_state_e;

  typedef struct packed {
    logic [JobW-1:0]        job;
    logic [AttemptW-1:0]    attempt;
    logic [StepW-1:0]       step;
    logic [QueueW-1:0]      queue_index;
    logic [LogNW-1:0]       log_n;
    logic [AxiAddrW-1:0]    addr;
    logic [ConstBurstW-1:0] bursts;
    logic [ModIdxW-1:0]     mod_index;
    logic [DstW-1:0]        dst;
  } block_t;

  const_state_e       state_q;
  block_t             blk_q;
  logic               pass;
  logic               passed_q;
  logic [DstW-1:0]    rr_q;
  logic               any_req;
  logic [DstW-1:0]    pick;
  logic               take;
  logic               aborted;
  logic               active;
  logic               quiet;
  logic [TrkCntW-1:0] trk_cnt_q;

  // ===========================================================================
  // Consumer choice
  // ===========================================================================

  always_comb begin
    logic [DstW-1:0] idx;
    any_req = 1'b0;
    pick    = '0;
    for (int unsigned i = 0; i < NumConstDst; i++) begin
      idx = rr_q + DstW'(i);
      if (!any_req && const_req_i[idx].valid) begin
        any_req = 1'b1;
        pick    = idx;
      end
    end
  end

  always_comb begin
    const_req_ready_o = '0;
    if (run_i && (state_q == ConstIdle)) begin
      const_req_ready_o[pick] = any_req;
    end
  end

  assign take    = |const_req_ready_o;
  assign aborted = abort_i[blk_q.job];
  assign active  = (state_q == ConstRun) && !halt_i && !aborted;
  assign take_o  = take;
  assign idle_o  = (state_q == ConstIdle);
  assign drop_o  = (state_q != ConstRun) || halt_i || aborted;

  always_comb begin
    tag_o             = '0;
    tag_o.job         = blk_q.job;
    tag_o.attempt     = blk_q.attempt;
    tag_o.step        = blk_q.step;
    tag_o.queue_index = blk_q.queue_index;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (take) begin
      rr_q <= pick + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      blk_q.job         <= const_req_i[pick].job;
      blk_q.attempt     <= const_req_i[pick].attempt;
      blk_q.step        <= const_req_i[pick].step;
      blk_q.queue_index <= const_req_i[pick].queue;
      blk_q.log_n       <= const_req_i[pick].log_n;
      blk_q.addr        <= const_req_i[pick].addr;
      blk_q.bursts      <= const_req_i[pick].bursts;
      blk_q.mod_index   <= const_req_i[pick].mod_index;
      blk_q.dst         <= pick;
    end
  end

  // ===========================================================================
  // Modulus lookup and bursts
  // ===========================================================================

  logic                   lookup_pend_q;
  logic                   mod_valid_q;
  logic [WordW-1:0]       q_q;
  logic [WordW:0]         mu_q;
  logic [5:0]             k_q;
  logic [ConstBurstW:0]   cur_q;
  logic                   at_trailer;

  assign open_req_o = active && !mod_valid_q && !lookup_pend_q;
  assign open_mod_o = blk_q.mod_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_pend_q <= 1'b0;
      mod_valid_q   <= 1'b0;
    end else if (take) begin
      lookup_pend_q <= 1'b0;
      mod_valid_q   <= 1'b0;
    end else begin
      if (open_gnt_i) begin
        lookup_pend_q <= 1'b1;
      end else if (open_done_i) begin
        lookup_pend_q <= 1'b0;
      end
      if (open_done_i) begin
        mod_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_done_i) begin
      q_q  <= open_rsp_i.q;
      mu_q <= open_rsp_i.mu;
      k_q  <= open_rsp_i.k;
    end
  end

  // A data burst takes a port whose beat buffer has no beats reserved. The
  // trailer is kept in registers, so it may take any port.
  logic [AxiPorts-1:0] buf_free;

  assign at_trailer   = (cur_q == (ConstBurstW + 1)'(blk_q.bursts));
  assign breq_valid_o = active && (cur_q <= (ConstBurstW + 1)'(blk_q.bursts));
  assign breq_ports_o = at_trailer ? '1 : buf_free;

  always_comb begin
    breq_o               = '0;
    breq_o.kind          = at_trailer ? KindTrailer : KindData;
    breq_o.burst         = BurstIdxW'(cur_q);
    breq_o.offset        = CursorW'(cur_q);
    breq_o.mem_base      = MemAguW'(blk_q.addr);
    breq_o.granule_words = RegWordsW'(BurstWords);
    breq_o.region_words  = '1;
    breq_o.extent_hi     = AddrSpace;
    breq_o.job           = blk_q.job;
    breq_o.attempt       = blk_q.attempt;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= '0;
    end else if (take) begin
      cur_q <= '0;
    end else if (bsel_i) begin
      cur_q <= cur_q + 1'b1;
    end
  end

  // ===========================================================================
  // Beat buffers
  // ===========================================================================

  // Each port keeps one burst of constant beats, reserved when the burst is
  // chosen for it, and one beat per cycle leaves towards the consumer.
  typedef struct packed {
    logic                  err;
    logic [ConstBeatW-1:0] beat;
    logic [AxiDataW-1:0]   data;
  } cbeat_t;

  logic   [AxiPorts-1:0]                const_data;
  logic   [AxiPorts-1:0]                const_trl;
  logic   [AxiPorts-1:0][BufCntW-1:0]   resv_q;
  logic   [AxiPorts-1:0][BufCntW-1:0]   fill_q;
  logic   [AxiPorts-1:0][ConstBufW-1:0] wr_ptr_q;
  logic   [AxiPorts-1:0][ConstBufW-1:0] rd_ptr_q;
  logic   [AxiPorts-1:0]                buf_rd;
  cbeat_t [AxiPorts-1:0]                buf_wr_data;
  cbeat_t [AxiPorts-1:0]                buf_rd_data;
  logic   [PortW-1:0]                   drain_rr_q;
  logic                                 drain_any;
  logic   [PortW-1:0]                   drain_pick;
  logic                                 out_valid_q;
  logic   [PortW-1:0]                   out_port_q;
  logic                                 flush;
  logic                                 bufs_empty;
  cbeat_t                               out_beat;

  assign flush = (state_q != ConstRun);

  for (genvar p = 0; p < AxiPorts; p++) begin : gen_buf
    assign const_data[p] = side_i[p].valid && (side_i[p].stream == StreamW'(ConstStream)) &&
                           (side_i[p].kind == KindData);
    assign const_trl[p]  = side_i[p].valid && (side_i[p].stream == StreamW'(ConstStream)) &&
                           (side_i[p].kind == KindTrailer);
    assign buf_free[p]   = (resv_q[p] == '0);
    assign buf_rd[p]     = drain_any && (drain_pick == PortW'(p));

    assign buf_wr_data[p] = '{
        err: side_i[p].err,
        beat: {side_i[p].burst[ConstBeatW-BeatIdxW-1:0], side_i[p].beat},
        data: side_i[p].data
    };

    vz_ram_1r1w #(
      .Depth (BurstBeats),
      .Width ($bits(cbeat_t))
    ) u_buf (
      .clk_i     (clk_i),
      .wr_en_i   (const_data[p]),
      .wr_addr_i (wr_ptr_q[p]),
      .wr_data_i (buf_wr_data[p]),
      .rd_en_i   (buf_rd[p]),
      .rd_addr_i (rd_ptr_q[p]),
      .rd_data_o (buf_rd_data[p])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        resv_q[p]   <= '0;
        fill_q[p]   <= '0;
        wr_ptr_q[p] <= '0;
        rd_ptr_q[p] <= '0;
      end else if (flush) begin
        resv_q[p]   <= '0;
        fill_q[p]   <= '0;
        wr_ptr_q[p] <= '0;
        rd_ptr_q[p] <= '0;
      end else begin
        resv_q[p] <= resv_q[p] + (bsel_i && !at_trailer && (bsel_port_i == PortW'(p)) ?
                                  BufCntW'(BurstBeats) : '0) - BufCntW'(buf_rd[p]);
        fill_q[p] <= fill_q[p] + BufCntW'(const_data[p]) - BufCntW'(buf_rd[p]);
        if (const_data[p]) begin
          wr_ptr_q[p] <= wr_ptr_q[p] + 1'b1;
        end
        if (buf_rd[p]) begin
          rd_ptr_q[p] <= rd_ptr_q[p] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    logic [PortW-1:0] idx;
    drain_any  = 1'b0;
    drain_pick = '0;
    for (int unsigned i = 0; i < AxiPorts; i++) begin
      idx = drain_rr_q + PortW'(i);
      if (!drain_any && !flush && (fill_q[idx] != '0)) begin
        drain_any  = 1'b1;
        drain_pick = idx;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_rr_q  <= '0;
      out_valid_q <= 1'b0;
      out_port_q  <= '0;
    end else begin
      out_valid_q <= drain_any;
      if (drain_any) begin
        drain_rr_q <= drain_pick + 1'b1;
        out_port_q <= drain_pick;
      end
    end
  end

  always_comb begin
    bufs_empty = !out_valid_q;
    for (int unsigned p = 0; p < AxiPorts; p++) begin
      if (fill_q[p] != '0) begin
        bufs_empty = 1'b0;
      end
    end
  end

  assign out_beat = buf_rd_data[out_port_q];

  // ===========================================================================
  // Checksum
  // ===========================================================================

  logic               out_data;
  logic               trl_any;
  logic [WordW-1:0]   trl_word;
  logic [ModIdxW-1:0] trl_mod;
  logic [LogNW-1:0]   trl_log;
  load_sum_in_t       sum_in;
  // constant words are not range checked
  /* verilator lint_off UNUSEDSIGNAL */
  load_range_t        range_res;
  /* verilator lint_on UNUSEDSIGNAL */
  // one block at a time, so the entry field stays zero
  /* verilator lint_off UNUSEDSIGNAL */
  load_contrib_t      contrib;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_data = out_valid_q && !flush;

  always_comb begin
    trl_any  = 1'b0;
    trl_word = '0;
    trl_mod  = '0;
    trl_log  = '0;
    for (int unsigned p = 0; p < AxiPorts; p++) begin
      if (const_trl[p]) begin
        trl_any  = 1'b1;
        trl_word = side_i[p].data[WordW-1:0];
        trl_mod  = side_i[p].data[WordW+:ModIdxW];
        trl_log  = side_i[p].data[WordW+8+:LogNW];
      end
    end
  end

  always_comb begin
    sum_in       = '0;
    sum_in.valid = out_data;
    sum_in.pos   = PosW'(out_beat.beat);
    sum_in.data  = out_beat.data;
  end

  vz_load_sum u_sum (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .in_i      (sum_in),
    .q_i       (q_q),
    .range_o   (range_res),
    .contrib_o (contrib)
  );

  logic                 trl_valid_q;
  logic [WordW-1:0]     trl_checksum_q;
  logic [ModIdxW-1:0]   trl_mod_index_q;
  logic [LogNW-1:0]     trl_log_n_q;
  logic [AccW-1:0]      acc_q;
  logic [ConstBeatW:0]  cnt_q;
  logic [PendW-1:0]     sum_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trl_valid_q <= 1'b0;
      acc_q       <= '0;
      cnt_q       <= '0;
      sum_pend_q  <= '0;
    end else begin
      sum_pend_q <= sum_pend_q + PendW'(out_data) - PendW'(contrib.valid);
      if (take) begin
        trl_valid_q <= 1'b0;
        acc_q       <= '0;
        cnt_q       <= '0;
      end else begin
        if (trl_any) begin
          trl_valid_q <= 1'b1;
        end
        if (contrib.valid) begin
          acc_q <= acc_q + AccW'(contrib.value);
          cnt_q <= cnt_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (trl_any) begin
      trl_checksum_q  <= trl_word;
      trl_mod_index_q <= trl_mod;
      trl_log_n_q     <= trl_log;
    end
  end

  // a beat with an error response is dropped and its error reported instead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      const_beat_o <= '0;
    end else begin
      for (int unsigned d = 0; d < NumConstDst; d++) begin
        const_beat_o[d].valid   <= out_data && !out_beat.err && (blk_q.dst == DstW'(d));
        const_beat_o[d].done    <= pass && (blk_q.dst == DstW'(d));
        const_beat_o[d].job     <= blk_q.job;
        const_beat_o[d].attempt <= blk_q.attempt;
        const_beat_o[d].beat    <= out_beat.beat;
        const_beat_o[d].data    <= out_beat.data;
      end
    end
  end

  // ===========================================================================
  // Block verdict
  // ===========================================================================

  logic             ready;
  logic             red_go;
  logic             red_ready;
  logic             red_pend_q;
  logic             red_done_q;
  logic             res_valid;
  logic [WordW-1:0] res_value;
  logic             trl_match;
  logic             verdict_ok;

  assign ready  = active && mod_valid_q && trl_valid_q && !red_pend_q && !red_done_q &&
                  (cnt_q == {blk_q.bursts, BeatIdxW'(0)});
  assign red_go = ready && red_ready;

  vz_csum_reduce #(
    .SumW (AccW),
    .TagW (1)
  ) u_reduce (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (red_go),
    .in_ready_o  (red_ready),
    .in_tag_i    (1'b0),
    .in_sum_i    (acc_q),
    .in_q_i      (q_q),
    .in_mu_i     (mu_q),
    .in_k_i      (k_q),
    .out_valid_o (res_valid),
    // one block at a time needs no tag
    /* verilator lint_off PINCONNECTEMPTY */
    .out_tag_o   (),
    /* verilator lint_on PINCONNECTEMPTY */
    .out_r_o     (res_value)
  );

  assign trl_match  = (trl_mod_index_q == blk_q.mod_index) && (trl_log_n_q == blk_q.log_n);
  assign verdict_ok = trl_match && (res_value == trl_checksum_q);
  assign pass       = res_valid && verdict_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      red_pend_q <= 1'b0;
      red_done_q <= 1'b0;
      passed_q   <= 1'b0;
    end else begin
      if (red_go) begin
        red_pend_q <= 1'b1;
      end else if (res_valid) begin
        red_pend_q <= 1'b0;
      end
      if (take) begin
        red_done_q <= 1'b0;
        passed_q   <= 1'b0;
      end else if (res_valid) begin
        red_done_q <= 1'b1;
        passed_q   <= verdict_ok;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o.valid   <= res_valid && !verdict_ok;
      err_o.stream  <= StreamW'(ConstStream);
      err_o.attempt <= blk_q.attempt;
      err_o.limb    <= '0;
      if (!trl_match) begin
        err_o.cause  <= CauseTrailer;
        err_o.detail <= {16'h0, 3'h0, blk_q.log_n, 2'h0, blk_q.mod_index,
                         16'h0, 3'h0, trl_log_n_q, 2'h0, trl_mod_index_q};
      end else begin
        err_o.cause  <= CauseLoadChecksum;
        err_o.detail <= {res_value, trl_checksum_q};
      end
    end
  end

  // ===========================================================================
  // Block state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_cnt_q <= '0;
    end else begin
      trk_cnt_q <= trk_cnt_q + TrkCntW'(trk_inc_i) - TrkCntW'(trk_dec_i);
    end
  end

  assign quiet = bufs_empty && (trk_cnt_q == '0) && !pending_i && (sum_pend_q == '0) &&
                 !red_pend_q &&
                 !lookup_pend_q;

  // a failed block waits for the abort that its error brings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ConstIdle;
    end else begin
      unique case (state_q)
        ConstIdle: begin
          if (take) begin
            state_q <= ConstRun;
          end
        end
        ConstRun: begin
          if (aborted) begin
            state_q <= ConstDrain;
          end else if (passed_q && quiet) begin
            state_q <= ConstIdle;
          end
        end
        ConstDrain: begin
          if (quiet) begin
            state_q <= ConstIdle;
          end
        end
        default: state_q <= ConstIdle;
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_ctrl_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({const_req_i[0].valid, const_req_i[1].valid, bsel_i, open_gnt_i,
                 open_done_i, trk_inc_i, trk_dec_i, const_data, const_trl}));

  a_req_fields: assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> (const_req_i[pick].bursts != '0) &&
             (const_req_i[pick].bursts <= ConstBurstW'(ConstBursts)));

  a_take_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(const_req_ready_o));

  a_bsel_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bsel_i |-> breq_valid_o);

  a_open_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_gnt_i |-> open_req_o);

  a_open_done_pending: assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_done_i |-> lookup_pend_q);

  a_trk_no_underflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    {1'b0, trk_cnt_q} + (TrkCntW + 1)'(trk_inc_i) >= (TrkCntW + 1)'(trk_dec_i));

  // the context runs one block, so no beat arrives while it is idle
  a_beats_running: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (const_data != '0) || (const_trl != '0) |-> (state_q != ConstIdle));

  a_one_trailer: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(const_trl));

  a_data_port_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bsel_i && !at_trailer |-> buf_free[bsel_port_i]);

  for (genvar p = 0; p < AxiPorts; p++) begin : gen_buf_asserts
    a_beat_in_block: assert property (@(posedge clk_i) disable iff (!rst_ni)
      const_data[p] |-> side_i[p].burst < BurstIdxW'(blk_q.bursts));

    // beats never outrun their reservation, so the buffer never overflows
    a_fill_reserved: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == ConstRun) |-> (fill_q[p] <= resv_q[p]) &&
                                (resv_q[p] <= BufCntW'(BurstBeats)));
  end

  a_cnt_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cnt_q <= {blk_q.bursts, BeatIdxW'(0)});

  a_one_beat: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({const_beat_o[1].valid, const_beat_o[1].done,
              const_beat_o[0].valid, const_beat_o[0].done}));

  a_done_drained: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass |-> (trk_cnt_q == '0));

  a_no_take_in_reset: assert property (@(posedge clk_i)
    !rst_ni |-> (const_req_ready_o == '0));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
