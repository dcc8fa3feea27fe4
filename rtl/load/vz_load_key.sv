// =============================================================================
// vz_load_key.sv : key stream context filling the key ring
// =============================================================================

module vz_load_key
  import vz_pkg::*;
  import vz_load_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  run_i,

  // stream requests and ring state
  input  key_req_t                              key_req_i,
  output logic                                  key_req_ready_o,
  output key_stat_t                             key_stat_o,
  input  key_rel_t                              key_rel_i,

  // job state
  input  logic [NumJobs-1:0]                    abort_i,
  input  logic                                  halt_i,
  input  logic                                  pending_i,
  output logic                                  take_o,
  output logic                                  idle_o,
  output load_tag_t                             tag_o,
  output logic                                  drop_o,

  // modulus lookups
  output logic                                  open_req_o,
  output logic [ModIdxW-1:0]                    open_mod_o,
  output logic [LimbW-1:0]                      open_limb_o,
  input  logic                                  open_gnt_i,
  input  logic                                  open_done_i,
  // MAX_LOG_N and VALID were checked at validation
  /* verilator lint_off UNUSEDSIGNAL */
  input  mod_entry_t                            open_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // bursts
  output logic                                  breq_valid_o,
  output load_breq_t                            breq_o,
  output logic [AxiPorts-1:0]                   breq_ports_o,
  input  logic                                  bsel_i,
  input  logic [$clog2(AxiPorts)-1:0]           bsel_port_i,
  input  logic [AxiPorts-1:0]                   port_share_i,

  // trackers
  input  logic                                  trk_inc_i,
  input  logic [3:0]                            trk_dec_i,
  input  logic [AxiPorts-1:0][1:0]              port_free_i,

  // beats from the ports and scratchpad writes
  // response errors are reported by the ports themselves
  /* verilator lint_off UNUSEDSIGNAL */
  input  load_side_t [AxiPorts-1:0]             side_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic       [NumGroups-1:0]            wr_valid_i,
  input  logic       [NumGroups-1:0][WrTagW-1:0] wr_tag_i,

  // check failures
  output load_err_t                             err_o
);

  // verilog_format: off
  localparam int unsigned TrkCntW   = $clog2(AxiPorts * NumTrk + 1);
  localparam int unsigned PendW     = 8;
  localparam int unsigned LandCntW  = BeatIdxW + 1;
  localparam int unsigned RingW     = SlotW + LogNMax - 8;
  localparam int unsigned PortCntW  = $clog2(AxiPorts + 1);
  localparam int unsigned PortW     = $clog2(AxiPorts);
  localparam int unsigned GroupCntW = $clog2(NumGroups + 1);
  localparam logic [MemAguW-1:0] AddrSpace = MemAguW'(1) << AxiAddrW;
  // verilog_format: on

  typedef enum logic [1:0] {
    KeyIdle  = 2'd0,
    KeyRun   = 2'd1,
    KeyDrain = 2'd2
  } key_state_e;

  typedef struct packed {
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [StepW-1:0]    step;
    logic [QueueW-1:0]   queue_index;
    logic [LogNW-1:0]    log_n;
    logic [PageW-1:0]    page;
    logic [LimbW-1:0]    limbs;
    logic [ModIdxW-1:0]  first_mod;
  } stream_t;


  key_state_e             state_q;
  stream_t                req_q;
  logic [KeyBurstW-1:0]   limb_bursts_q;
  logic [KeyPosW-1:0]     limb_beats_q;
  logic [RingW-1:0]       ring_q;
  logic [RegAguW-1:0]     ring_base_q;
  logic [RegWordsW-1:0]   region_words_q;

  logic                   take;
  logic                   aborted;
  logic                   active;
  logic                   quiet;
  logic [TrkCntW-1:0]     trk_cnt_q;

  assign take    = key_req_i.valid && key_req_ready_o;
  assign aborted = abort_i[req_q.job];
  assign active  = (state_q == KeyRun) && !halt_i && !aborted;

  assign key_req_ready_o = run_i && (state_q == KeyIdle);
  assign take_o          = take;
  assign idle_o          = (state_q == KeyIdle);
  assign drop_o          = (state_q != KeyRun) || halt_i || aborted;

  always_comb begin
    tag_o             = '0;
    tag_o.job         = req_q.job;
    tag_o.attempt     = req_q.attempt;
    tag_o.step        = req_q.step;
    tag_o.queue_index = req_q.queue_index;
  end

  // request fields and the per-stream constants
  always_ff @(posedge clk_i) begin
    if (take) begin
      req_q.job         <= key_req_i.job;
      req_q.attempt     <= key_req_i.attempt;
      req_q.step        <= key_req_i.step;
      req_q.queue_index <= key_req_i.queue;
      req_q.log_n       <= key_req_i.log_n;
      req_q.page        <= key_req_i.region_base;
      req_q.limbs       <= key_req_i.limbs;
      req_q.first_mod   <= key_req_i.first_mod;
      limb_bursts_q     <= KeyBurstW'(key_req_i.digits) << (key_req_i.log_n - LogNW'(7));
      limb_beats_q      <= KeyPosW'(key_req_i.digits) << (key_req_i.log_n - LogNW'(BeatIdxW - 1));
      ring_q            <= RingW'(key_req_i.ring_slots) << (key_req_i.log_n - LogNW'(8));
      ring_base_q       <= RegAguW'(key_req_i.ring_slot) << key_req_i.log_n;
      region_words_q    <= RegWordsW'(key_req_i.region_slots) << key_req_i.log_n;
    end
  end

  // ===========================================================================
  // Key limb windows and lookups
  // ===========================================================================

  logic [LimbW-1:0]                      open_ptr_q;
  logic [LimbW-1:0]                      checked_q;
  logic                                  lookup_pend_q;
  logic [LimbW-1:0]                      open_ahead;
  logic [KeyLimbW-1:0]                   head;
  logic                                  pass;

  assign open_ahead  = open_ptr_q - checked_q;
  assign head        = checked_q[KeyLimbW-1:0];
  assign open_req_o  = active && (open_ptr_q < req_q.limbs) && !lookup_pend_q &&
                       (open_ahead < LimbW'(KeyLimbWin));
  assign open_mod_o  = req_q.first_mod + ModIdxW'(open_ptr_q);
  assign open_limb_o = open_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_ptr_q    <= '0;
      checked_q     <= '0;
      lookup_pend_q <= 1'b0;
    end else if (take) begin
      open_ptr_q    <= '0;
      checked_q     <= '0;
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
      if (pass) begin
        checked_q <= checked_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Burst cursor
  // ===========================================================================

  // One address runs over the whole stream: a key limb's trailer follows its
  // last data burst, and the next key limb follows the trailer's KiB.
  logic [LimbW-1:0]     cur_limb_q;
  logic [KeyBurstW-1:0] cur_burst_q;
  logic [AxiAddrW-1:0]  addr_q;
  logic [RingW-1:0]     ring_pos_q;
  logic [RegAguW-1:0]   ring_word_q;
  logic [KeyPtrW-1:0]   issued_q;
  logic [KeyPtrW-1:0]   released_q;
  logic [KeyPtrW-1:0]   limit_q;
  logic [AxiPorts-1:0][KeyPortCntW-1:0] port_cnt_q;
  logic [AxiPorts-1:0][KeyPortCntW-1:0] port_win;
  logic [AxiPorts-1:0]  port_ok;
  logic [KeyPtrW-1:0]   landed_q;
  logic                 at_trailer;
  logic                 data_ok;
  logic                 issue_data;
  logic                 land;
  logic                 ring_wrap;

  // A key burst goes only to a port that holds fewer than its share of key
  // bursts between selection and last beat. The landed count bounds the
  // stream only through the landing slots, because memory returns due bursts
  // in any order and a port must not wait for another port's late burst.
  // While another stream uses a port the share drops to KeyShareWin, so that
  // the bursts of that stream wait in memory behind fewer key bursts.
  logic slot_free;

  assign at_trailer = (cur_burst_q == limb_bursts_q);
  assign slot_free  = ((issued_q - landed_q) < KeyPtrW'(KeySlots));
  assign data_ok    = (issued_q < limit_q) && slot_free;
  assign ring_wrap  = (ring_pos_q == ring_q - 1'b1);
  assign issue_data = bsel_i && !at_trailer;

  for (genvar p = 0; p < AxiPorts; p++) begin : gen_port_ok
    assign port_win[p] = port_share_i[p] ? KeyPortCntW'(KeyShareWin) : KeyPortCntW'(KeyPortWin);
    assign port_ok[p]  = (port_cnt_q[p] < port_win[p]);
  end

  assign breq_valid_o = active && (cur_limb_q < req_q.limbs) && (cur_limb_q < open_ptr_q) &&
                        (port_ok != '0) && (at_trailer || data_ok);
  assign breq_ports_o = port_ok;

  always_comb begin
    breq_o               = '0;
    breq_o.kind          = at_trailer ? KindTrailer : KindData;
    breq_o.limb          = cur_limb_q;
    breq_o.burst         = BurstIdxW'(issued_q[KeySlotW-1:0]);
    breq_o.mem_base      = MemAguW'(addr_q);
    breq_o.reg_base      = ring_word_q;
    breq_o.granule_words = RegWordsW'(BurstWords);
    breq_o.region_words  = region_words_q;
    breq_o.extent_hi     = AddrSpace;
    breq_o.job           = req_q.job;
    breq_o.attempt       = req_q.attempt;
    breq_o.page          = req_q.page;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_limb_q  <= '0;
      cur_burst_q <= '0;
      ring_pos_q  <= '0;
      issued_q    <= '0;
      released_q  <= '0;
      limit_q     <= '0;
    end else if (take) begin
      cur_limb_q  <= '0;
      cur_burst_q <= '0;
      ring_pos_q  <= '0;
      issued_q    <= '0;
      released_q  <= '0;
      limit_q     <= '0;
    end else begin
      released_q <= key_rel_i.released;
      limit_q    <= released_q + KeyPtrW'(ring_q);
      if (bsel_i) begin
        cur_burst_q <= at_trailer ? '0 : cur_burst_q + 1'b1;
        cur_limb_q  <= at_trailer ? cur_limb_q + 1'b1 : cur_limb_q;
      end
      if (issue_data) begin
        issued_q   <= issued_q + 1'b1;
        ring_pos_q <= ring_wrap ? '0 : ring_pos_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      addr_q      <= key_req_i.addr;
      ring_word_q <= RegAguW'(key_req_i.ring_slot) << key_req_i.log_n;
    end else begin
      if (bsel_i) begin
        addr_q <= addr_q + AxiAddrW'(1024);
      end
      if (issue_data) begin
        ring_word_q <= ring_wrap ? ring_base_q : ring_word_q + RegAguW'(BurstWords);
      end
    end
  end

  // ===========================================================================
  // Landing
  // ===========================================================================

  // Beats of one burst may be written in any order. A burst has landed when
  // its sixteen beats are in, and the landed count only passes whole bursts.
  logic [KeyBurstW-1:0]                        bl_q [KeySlots];
  logic [NumGroups-1:0]                        wr_hit_q;
  logic [NumGroups-1:0][KeySlotW-1:0]          wr_slot_q;
  logic [KeySlots-1:0][LandCntW-1:0]           land_cnt_q;
  logic [KeySlots-1:0][GroupCntW-1:0]          land_inc;
  logic [KeySlotW-1:0]                         land_slot;

  assign land_slot = landed_q[KeySlotW-1:0];
  assign land      = (land_cnt_q[land_slot] == LandCntW'(BurstBeats));

  always_ff @(posedge clk_i) begin
    if (issue_data) begin
      bl_q[issued_q[KeySlotW-1:0]] <= cur_burst_q;
    end
  end

  // key bursts per port, from the choice of the port to the last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_cnt_q <= '0;
    end else if (take) begin
      port_cnt_q <= '0;
    end else begin
      for (int unsigned p = 0; p < AxiPorts; p++) begin
        port_cnt_q[p] <= port_cnt_q[p] + KeyPortCntW'(bsel_i && (bsel_port_i == PortW'(p))) -
                         KeyPortCntW'(port_free_i[p]);
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < KeySlots; s++) begin
      land_inc[s] = '0;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        if (wr_hit_q[g] && (wr_slot_q[g] == KeySlotW'(s))) begin
          land_inc[s] = land_inc[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_hit_q   <= '0;
      wr_slot_q  <= '0;
      land_cnt_q <= '0;
      landed_q   <= '0;
    end else begin
      for (int unsigned g = 0; g < NumGroups; g++) begin
        wr_hit_q[g]  <= wr_valid_i[g] && wr_tag_i[g][WrTagW-1];
        wr_slot_q[g] <= wr_tag_i[g][KeySlotW-1:0];
      end
      if (take) begin
        land_cnt_q <= '0;
        landed_q   <= '0;
      end else begin
        for (int unsigned s = 0; s < KeySlots; s++) begin
          if (land && (land_slot == KeySlotW'(s))) begin
            land_cnt_q[s] <= '0;
          end else begin
            land_cnt_q[s] <= land_cnt_q[s] + LandCntW'(land_inc[s]);
          end
        end
        if (land) begin
          landed_q <= landed_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Key limb windows
  // ===========================================================================

  logic [AxiPorts-1:0][KeyBurstW-1:0]    side_burst;
  logic [AxiPorts-1:0]                   key_data;
  logic [KeyLimbWin-1:0][KeyIncW-1:0]    inc_n;
  logic                                  head_ready;
  logic [WordW-1:0]                      head_q;
  logic [MuW-1:0]                        head_mu;
  logic [KW-1:0]                         head_k;
  logic [KeyAccW-1:0]                    head_acc;
  // the reduction constants play no part in the verdict
  /* verilator lint_off UNUSEDSIGNAL */
  key_win_t                              res_win;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  res_bad;
  logic                                  red_go;
  logic                                  red_ready;
  logic                                  red_pend_q;
  logic                                  res_valid;
  logic [KeyLimbW-1:0]                   res_entry;
  logic [WordW-1:0]                      res_value;
  logic                                  ready;

  for (genvar p = 0; p < AxiPorts; p++) begin : gen_side_burst
    assign side_burst[p] = bl_q[side_i[p].burst[KeySlotW-1:0]];
  end

  vz_load_key_win u_win (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .take_i       (take),
    .run_i        (state_q == KeyRun),
    .open_done_i  (open_done_i),
    .open_limb_i  (open_ptr_q),
    .open_mod_i   (open_mod_o),
    .open_rsp_i   (open_rsp_i),
    .side_i       (side_i),
    .side_burst_i (side_burst),
    .data_o       (key_data),
    .inc_n_o      (inc_n),
    .head_i       (head),
    .limb_beats_i (limb_beats_q),
    .head_ready_o (head_ready),
    .head_q_o     (head_q),
    .head_mu_o    (head_mu),
    .head_k_o     (head_k),
    .head_acc_o   (head_acc),
    .red_go_i     (red_go),
    .pass_i       (pass),
    .res_entry_i  (res_entry),
    .res_win_o    (res_win),
    .res_bad_o    (res_bad)
  );

  // ===========================================================================
  // Key limb verdict
  // ===========================================================================

  // Only the oldest unchecked key limb is reduced, so key limbs pass in order.
  assign ready  = active && head_ready;
  assign red_go = ready && red_ready;

  vz_csum_reduce #(
    .SumW (KeyAccW),
    .TagW (KeyLimbW)
  ) u_reduce (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (red_go),
    .in_ready_o  (red_ready),
    .in_tag_i    (head),
    .in_sum_i    (head_acc),
    .in_q_i      (head_q),
    .in_mu_i     (head_mu),
    .in_k_i      (head_k),
    .out_valid_o (res_valid),
    .out_tag_o   (res_entry),
    .out_r_o     (res_value)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      red_pend_q <= 1'b0;
    end else if (red_go) begin
      red_pend_q <= 1'b1;
    end else if (res_valid) begin
      red_pend_q <= 1'b0;
    end
  end

  // the range check is reported first, then the trailer, then the checksum
  logic trl_match;
  logic verdict_ok;

  assign trl_match  = (res_win.trl_mod_index == res_win.mod_index) &&
                      (res_win.trl_log_n == req_q.log_n);
  assign verdict_ok = !res_bad && trl_match && (res_value == res_win.trl_checksum);
  assign pass       = res_valid && verdict_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o.valid   <= res_valid && !verdict_ok;
      err_o.stream  <= StreamW'(KeyStream);
      err_o.attempt <= req_q.attempt;
      err_o.limb    <= res_win.limb;
      if (res_bad) begin
        err_o.cause  <= CauseLoadRange;
        err_o.detail <= 64'(res_win.q);
      end else if (!trl_match) begin
        err_o.cause  <= CauseTrailer;
        err_o.detail <= {16'h0, 3'h0, req_q.log_n, 2'h0, res_win.mod_index,
                         16'h0, 3'h0, res_win.trl_log_n, 2'h0, res_win.trl_mod_index};
      end else begin
        err_o.cause  <= CauseLoadChecksum;
        err_o.detail <= {res_value, res_win.trl_checksum};
      end
    end
  end

  // ===========================================================================
  // Beats in flight
  // ===========================================================================

  // Beats pushed towards the scratchpad and into the checksum pipelines are
  // counted until their write and their sum are in, so a stream that is
  // taken after a drain never sees a late beat of the one before.
  logic [PendW-1:0]     wr_pend_q;
  logic [PendW-1:0]     sum_pend_q;
  logic [PortCntW-1:0]  rx_n;
  logic [GroupCntW-1:0] wr_n;
  logic [KeyIncW+1:0]   add_n;

  always_comb begin
    rx_n  = '0;
    wr_n  = '0;
    add_n = '0;
    for (int unsigned p = 0; p < AxiPorts; p++) begin
      rx_n = rx_n + PortCntW'(key_data[p]);
    end
    for (int unsigned g = 0; g < NumGroups; g++) begin
      wr_n = wr_n + GroupCntW'(wr_hit_q[g]);
    end
    for (int unsigned e = 0; e < KeyLimbWin; e++) begin
      add_n = add_n + (KeyIncW + 2)'(inc_n[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pend_q  <= '0;
      sum_pend_q <= '0;
      trk_cnt_q  <= '0;
    end else begin
      wr_pend_q  <= wr_pend_q + PendW'(rx_n) - PendW'(wr_n);
      sum_pend_q <= sum_pend_q + PendW'(rx_n) - PendW'(add_n);
      trk_cnt_q  <= trk_cnt_q + TrkCntW'(trk_inc_i) - TrkCntW'(trk_dec_i);
    end
  end

  assign quiet = (trk_cnt_q == '0) && !pending_i && (wr_pend_q == '0) && (sum_pend_q == '0) &&
                 !red_pend_q && !lookup_pend_q;

  // ===========================================================================
  // Stream state
  // ===========================================================================

  // The stream stays open after its last release until every key limb has
  // passed, so the vector unit can still see the last key limb checked.
  logic finished;

  assign finished = (cur_limb_q == req_q.limbs) && (checked_q == req_q.limbs) &&
                    (released_q == issued_q) && quiet;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= KeyIdle;
    end else begin
      unique case (state_q)
        KeyIdle: begin
          if (take) begin
            state_q <= KeyRun;
          end
        end
        KeyRun: begin
          if (aborted) begin
            state_q <= KeyDrain;
          end else if (finished && !halt_i) begin
            state_q <= KeyIdle;
          end
        end
        KeyDrain: begin
          if (quiet) begin
            state_q <= KeyIdle;
          end
        end
        default: state_q <= KeyIdle;
      endcase
    end
  end

  // the fields read zero while no stream is open
  always_comb begin
    key_stat_o = '0;
    if (state_q == KeyRun) begin
      key_stat_o.valid   = 1'b1;
      key_stat_o.job     = req_q.job;
      key_stat_o.attempt = req_q.attempt;
      key_stat_o.landed  = landed_q;
      key_stat_o.checked = checked_q;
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
    !$isunknown({key_req_i.valid, bsel_i, open_gnt_i, open_done_i, trk_inc_i, trk_dec_i,
                 wr_valid_i}));

  a_req_fields: assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> (key_req_i.limbs != '0) && (key_req_i.digits != '0) &&
             (key_req_i.ring_slots != '0) && (key_req_i.log_n >= LogNW'(LogNMin)) &&
             (key_req_i.log_n <= LogNW'(LogNMax)));

  a_bsel_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bsel_i |-> breq_valid_o);

  a_open_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_gnt_i |-> open_req_o);

  a_open_done_pending: assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_done_i |-> lookup_pend_q);

  a_trk_no_underflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    {1'b0, trk_cnt_q} + (TrkCntW + 1)'(trk_inc_i) >= (TrkCntW + 1)'(trk_dec_i));

  a_pend_no_underflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ({1'b0, wr_pend_q} + (PendW + 1)'(rx_n) >= (PendW + 1)'(wr_n)) &&
    ({1'b0, sum_pend_q} + (PendW + 1)'(rx_n) >= (PendW + 1)'(add_n)));

  // the vector unit releases only landed bursts, so the ring never overruns
  a_release_landed: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == KeyRun) && !take |-> released_q <= landed_q);

  a_ring_space: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_data |-> (issued_q - released_q) < KeyPtrW'(ring_q));

  a_landed_issued: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == KeyRun) |-> landed_q <= issued_q);

  a_slot_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == KeyRun) |-> (issued_q - landed_q) <= KeyPtrW'(KeySlots));

  a_slot_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_data |-> (issued_q - landed_q) < KeyPtrW'(KeySlots));

  a_port_ok: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bsel_i |-> port_ok[bsel_port_i]);

  a_port_shared: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bsel_i && port_share_i[bsel_port_i] |-> port_cnt_q[bsel_port_i] < KeyPortCntW'(KeyShareWin));

  for (genvar p = 0; p < AxiPorts; p++) begin : gen_port_cnt_asserts
    a_port_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_cnt_q[p] <= KeyPortCntW'(KeyPortWin));

    a_port_no_underflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
      {1'b0, port_cnt_q[p]} + (KeyPortCntW + 1)'(bsel_i && (bsel_port_i == PortW'(p))) >=
        (KeyPortCntW + 1)'(port_free_i[p]));
  end

  for (genvar s = 0; s < KeySlots; s++) begin : gen_land_asserts
    a_land_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      land_cnt_q[s] <= LandCntW'(BurstBeats));
  end

  a_checked_in_window: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass |-> (res_entry == head) && (checked_q < open_ptr_q));

  a_closed_drained: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q != KeyIdle) |=> (state_q != KeyIdle) || $past(quiet));

  a_no_take_in_reset: assert property (@(posedge clk_i)
    !rst_ni |-> !key_req_ready_o);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
