// =============================================================================
// vz_load_ctx.sv : LOAD stream context with its two address quads
// =============================================================================

module vz_load_ctx
  import vz_pkg::*;
  import vz_load_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,

  // step take
  input  logic                take_i,
  input  load_step_t          step_i,
  output logic                idle_o,
  output logic                run_o,
  output load_step_t          step_o,

  // job state
  input  logic [NumJobs-1:0]  abort_i,
  input  logic                halt_i,
  input  logic                quiet_i,
  output logic                drop_o,

  // producer progress
  input  logic                prod_valid_i,
  input  logic [LimbW-1:0]    prod_count_i,

  // limb opening
  output logic                open_req_o,
  output logic [ModIdxW-1:0]  open_mod_o,
  output logic [LimbW-1:0]    open_limb_o,
  input  logic                open_gnt_i,
  input  logic                open_done_i,

  // bursts
  output logic                breq_valid_o,
  output load_breq_t          breq_o,
  input  logic                bsel_i,

  // trackers
  input  logic                trk_inc_i,
  input  logic [3:0]          trk_dec_i,

  // limb reports
  output logic [LimbW-1:0]    rep_limb_o,
  input  logic                rep_i
);

  // verilog_format: off
  localparam int unsigned TrkCntW = $clog2(AxiPorts * NumTrk + 1);
  localparam int unsigned LimbWordsW = LogNMax + 1;
  // verilog_format: on

  typedef enum logic [1:0] {
    CtxIdle  = 2'd0,
    CtxRun   = 2'd1,
    CtxDrain = 2'd2
  } ctx_state_e;

  ctx_state_e             state_q;
  load_step_t             step_q;
  logic [CursorW-1:0]     bursts_q;
  logic [RegWordsW-1:0]   granule_words_q;
  logic [RegWordsW-1:0]   region_words_q;
  logic [MemAguW-1:0]     extent_hi_q;
  logic [LimbW-1:0]       cur_limb_q;
  logic [CursorW-1:0]     cur_burst_q;
  logic [LimbW-1:0]       open_ptr_q;
  logic [LimbW-1:0]       rep_ptr_q;
  logic                   lookup_pend_q;
  logic [LimbW-1:0]       prod_count_q;
  logic [TrkCntW-1:0]     trk_cnt_q;

  logic                   aborted;
  logic                   active;
  logic                   last_rep;
  logic                   at_trailer;
  logic                   prod_ok;
  logic [LimbW-1:0]       open_ahead;
  logic [MemAguW-1:0]     mem_addr;
  logic [RegAguW-1:0]     reg_addr;
  logic                   mem_advance;
  logic                   reg_advance;

  assign aborted  = abort_i[step_q.job];
  assign active   = (state_q == CtxRun) && !halt_i && !aborted;
  assign last_rep = rep_i && (rep_ptr_q == step_q.limb_count - 1'b1);

  assign idle_o     = (state_q == CtxIdle);
  assign run_o      = (state_q == CtxRun);
  assign step_o     = step_q;
  assign drop_o     = (state_q != CtxRun) || halt_i || aborted;
  assign rep_limb_o = rep_ptr_q;

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CtxIdle;
    end else begin
      unique case (state_q)
        CtxIdle: begin
          if (take_i) begin
            state_q <= CtxRun;
          end
        end
        CtxRun: begin
          if (aborted) begin
            state_q <= CtxDrain;
          end else if (last_rep) begin
            state_q <= CtxIdle;
          end
        end
        CtxDrain: begin
          if (quiet_i && (trk_cnt_q == '0) && !lookup_pend_q) begin
            state_q <= CtxIdle;
          end
        end
        default: state_q <= CtxIdle;
      endcase
    end
  end

  // step fields and the per-step constants
  always_ff @(posedge clk_i) begin
    if (take_i) begin
      step_q          <= step_i;
      bursts_q        <= CursorW'(1) << (step_i.log_n - LogNW'(8));
      granule_words_q <= step_i.granule ? RegWordsW'(BurstWords)
                                        : RegWordsW'(LimbWordsW'(1) << step_i.log_n);
      region_words_q  <= RegWordsW'(step_i.region_slots) << step_i.log_n;
      extent_hi_q     <= MemAguW'(step_i.extent_base) + (MemAguW'(step_i.extent_len_kib) << 10);
    end
  end

  // ===========================================================================
  // Limb opening and reports
  // ===========================================================================

  assign open_ahead  = open_ptr_q - rep_ptr_q;
  assign open_req_o  = active && (open_ptr_q < step_q.limb_count) && !lookup_pend_q &&
                       (open_ahead < LimbW'(LimbWin));
  assign open_mod_o  = step_q.first_mod + ModIdxW'(open_ptr_q);
  assign open_limb_o = open_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_ptr_q    <= '0;
      rep_ptr_q     <= '0;
      lookup_pend_q <= 1'b0;
    end else if (take_i) begin
      open_ptr_q    <= '0;
      rep_ptr_q     <= '0;
      lookup_pend_q <= 1'b0;
    end else begin
      if (open_gnt_i) begin
        lookup_pend_q <= 1'b1;
      end else if (open_done_i) begin
        lookup_pend_q <= 1'b0;
      end
      if (open_done_i) begin
        open_ptr_q <= open_ptr_q + 1'b1;
      end
      if (rep_i) begin
        rep_ptr_q <= rep_ptr_q + 1'b1;
      end
    end
  end

  // producer count, refreshed by the rotating query
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_count_q <= '0;
    end else if (take_i) begin
      prod_count_q <= '0;
    end else if (prod_valid_i) begin
      prod_count_q <= prod_count_i;
    end
  end

  // ===========================================================================
  // Burst cursor
  // ===========================================================================

  assign at_trailer = (cur_burst_q == bursts_q);
  assign prod_ok    = !step_q.has_producer || step_q.sync_whole || (prod_count_q > cur_limb_q);

  assign breq_valid_o = active && (cur_limb_q < step_q.limb_count) && (cur_limb_q < open_ptr_q) &&
                        prod_ok;

  always_comb begin
    breq_o               = '0;
    breq_o.kind          = at_trailer ? KindTrailer : KindData;
    breq_o.limb          = cur_limb_q;
    breq_o.burst         = cur_burst_q[BurstIdxW-1:0];
    breq_o.offset        = step_q.granule ? '0 : cur_burst_q;
    breq_o.mem_base      = mem_addr;
    breq_o.reg_base      = reg_addr;
    breq_o.granule_words = granule_words_q;
    breq_o.region_words  = region_words_q;
    breq_o.extent_lo     = MemAguW'(step_q.extent_base);
    breq_o.extent_hi     = extent_hi_q;
    breq_o.job           = step_q.job;
    breq_o.attempt       = step_q.attempt;
    breq_o.page          = step_q.page;
  end

  // With GRANULE 0 both quads step once per limb, after the trailer. With
  // GRANULE 1 every data burst steps both and the trailer steps memory only.
  assign mem_advance = bsel_i && (step_q.granule || at_trailer);
  assign reg_advance = bsel_i && (step_q.granule ? !at_trailer : at_trailer);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_limb_q  <= '0;
      cur_burst_q <= '0;
    end else if (take_i) begin
      cur_limb_q  <= '0;
      cur_burst_q <= '0;
    end else if (bsel_i) begin
      cur_burst_q <= at_trailer ? '0 : cur_burst_q + 1'b1;
      cur_limb_q  <= at_trailer ? cur_limb_q + 1'b1 : cur_limb_q;
    end
  end

  vz_agu #(
    .BaseW  (MemAguW),
    .IndexW (WordW),
    .Shift  (10)
  ) u_mem_agu (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .load_i    (take_i),
    .base_i    (MemAguW'(step_i.mem_base)),
    .index_i   (step_i.mem_index),
    .incr_i    (step_i.mem_incr),
    .mode_i    (step_i.mem_mode),
    .rc_bits_i (step_i.mem_rc_bits),
    .mod_len_i (step_i.mem_mod_len),
    .advance_i (mem_advance),
    .addr_o    (mem_addr),
    // the index itself is not needed, only the address
    /* verilator lint_off PINCONNECTEMPTY */
    .index_o   ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  vz_agu #(
    .BaseW  (RegAguW),
    .IndexW (WordW),
    .Shift  (8)
  ) u_reg_agu (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .load_i    (take_i),
    .base_i    ({2'b00, step_i.reg_base, 8'h00}),
    .index_i   (step_i.reg_index),
    .incr_i    (step_i.reg_incr),
    .mode_i    (step_i.reg_mode),
    .rc_bits_i (step_i.reg_rc_bits),
    .mod_len_i (step_i.reg_mod_len),
    .advance_i (reg_advance),
    .addr_o    (reg_addr),
    /* verilator lint_off PINCONNECTEMPTY */
    .index_o   ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Trackers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_cnt_q <= '0;
    end else begin
      trk_cnt_q <= trk_cnt_q + TrkCntW'(trk_inc_i) - TrkCntW'(trk_dec_i);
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
    !$isunknown({take_i, bsel_i, open_gnt_i, open_done_i, rep_i, trk_inc_i, trk_dec_i}));

  a_take_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i |-> idle_o);

  a_bsel_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bsel_i |-> breq_valid_o);

  a_open_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_gnt_i |-> open_req_o);

  a_open_done_pending: assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_done_i |-> lookup_pend_q);

  a_trk_no_underflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    {1'b0, trk_cnt_q} + (TrkCntW + 1)'(trk_inc_i) >= (TrkCntW + 1)'(trk_dec_i));

  a_report_in_window: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rep_i |-> run_o && (rep_ptr_q < open_ptr_q));

  a_done_drained: assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_o && last_rep |-> (trk_cnt_q == '0) && (cur_limb_q == step_q.limb_count));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
