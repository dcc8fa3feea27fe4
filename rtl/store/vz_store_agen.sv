// =============================================================================
// vz_store_agen.sv : STORE burst addresses and run-time checks, one limb at a time
// =============================================================================

module vz_store_agen
  import vz_pkg::*;
  import vz_store_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,

  // step records
  output logic               srv_ready_o,
  input  logic               srv_valid_i,
  input  logic [RecW-1:0]    srv_idx_i,
  input  st_step_t           srv_step_i,
  input  st_rec_state_t      srv_state_i,
  output st_wb_t             wb_o,

  // limb in service, ended by the issue stage
  output logic               act_valid_o,
  output st_step_t           act_o,
  output logic               act_link_o,
  output logic [EntW-1:0]    act_prev_o,
  input  logic               end_i,
  input  logic               stop_i,
  input  logic [EntW-1:0]    end_ent_i,

  // modulus lookup
  output mod_rd_req_t        mod_rd_req_o,
  input  mod_rd_rsp_t        mod_rd_rsp_i,

  // checked bursts
  output logic               cand_valid_o,
  output st_cand_t           cand_o,
  input  logic               cand_take_i
);

  localparam int unsigned SettleW = 2;

  // ===========================================================================
  // Limb start and end
  // ===========================================================================

  // The record is copied at the start of each limb, so the record table is
  // free for the next pick while this limb runs.
  logic                  act_q;
  logic                  start;
  st_step_t              step_q;
  logic [RecW-1:0]       rec_idx_q;
  logic                  link_q;
  logic [EntW-1:0]       prev_q;
  logic [BurstIdxW-1:0]  bursts_q;
  logic [BlkW-1:0]       region_blks_q;
  logic [KibW-1:0]       window_end_q;
  logic [3:0]            size_shift;

  assign size_shift  = 4'(srv_step_i.log_n - LogNW'(BlkShift));
  assign start       = srv_valid_i;
  assign srv_ready_o = !act_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q         <= 1'b0;
      step_q        <= '0;
      rec_idx_q     <= '0;
      link_q        <= 1'b0;
      prev_q        <= '0;
      bursts_q      <= '0;
      region_blks_q <= '0;
      window_end_q  <= '0;
    end else begin
      if (start) begin
        act_q         <= 1'b1;
        step_q        <= srv_step_i;
        rec_idx_q     <= srv_idx_i;
        link_q        <= (srv_state_i.limb != '0);
        prev_q        <= srv_state_i.prev_ent;
        bursts_q      <= BurstIdxW'(1) << size_shift;
        region_blks_q <= BlkW'(srv_step_i.region_slots) << size_shift;
        window_end_q  <= KibW'(srv_step_i.window_base_kib) + KibW'(srv_step_i.window_len_kib);
      end else if (act_q && end_i) begin
        act_q <= 1'b0;
      end
    end
  end

  assign act_valid_o = act_q;
  assign act_o       = step_q;
  assign act_link_o  = link_q;
  assign act_prev_o  = prev_q;

  // ===========================================================================
  // Address quads
  // ===========================================================================

  logic                  mem_advance;
  logic                  reg_advance;
  logic [MemAddrW-1:0]   mem_addr;
  logic [BlkW-1:0]       reg_addr;
  logic [WordW-1:0]      mem_index;
  logic [WordW-1:0]      reg_index;

  vz_agu #(
    .BaseW  (MemAddrW),
    .IndexW (WordW),
    .Shift  (10)
  ) u_mem_agu (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .load_i    (start),
    .base_i    (MemAddrW'(srv_step_i.mem_base)),
    .index_i   (srv_state_i.mem_index),
    .incr_i    (srv_step_i.mem_incr),
    .mode_i    (srv_step_i.mem_mode),
    .rc_bits_i (srv_step_i.mem_rc_bits),
    .mod_len_i (srv_step_i.mem_mod_len),
    .advance_i (mem_advance),
    .addr_o    (mem_addr),
    .index_o   (mem_index)
  );

  vz_agu #(
    .BaseW  (BlkW),
    .IndexW (WordW),
    .Shift  (0)
  ) u_reg_agu (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .load_i    (start),
    .base_i    (BlkW'(srv_step_i.reg_base)),
    .index_i   (srv_state_i.reg_index),
    .incr_i    (srv_step_i.reg_incr),
    .mode_i    (srv_step_i.reg_mode),
    .rc_bits_i (srv_step_i.reg_rc_bits),
    .mod_len_i (srv_step_i.reg_mod_len),
    .advance_i (reg_advance),
    .addr_o    (reg_addr),
    .index_o   (reg_index)
  );

  // ===========================================================================
  // Limb sequencing
  // ===========================================================================

  // Each limb waits two cycles after its start for the modulus lookup. The
  // record is picked only once its producer has finished the limb.
  logic [LimbW-1:0]      limb_q;
  logic [BurstIdxW-1:0]  burst_q;
  logic                  done_q;
  logic [SettleW-1:0]    settle_q;
  logic                  mod_req_q;
  logic                  mod_wait_q;
  logic [ModIdxW-1:0]    mod_index_q;
  st_mod_t               mod_q;
  logic                  mod_ded_q;
  logic                  fire;
  logic                  can_fire;
  logic                  is_trailer;
  logic                  last_limb;
  logic                  s1_free;

  assign is_trailer = (burst_q == bursts_q);
  assign last_limb  = (limb_q == step_q.limb_count - 1'b1);
  assign can_fire   = act_q && !end_i && !done_q && (settle_q == '0);
  assign fire       = can_fire && s1_free;

  // GRANULE 1 steps both quads per data burst and the memory quad per trailer
  assign mem_advance = fire && (step_q.granule_burst || is_trailer);
  assign reg_advance = fire && (step_q.granule_burst ? !is_trailer : is_trailer);

  assign mod_rd_req_o = '{valid: mod_req_q, index: mod_index_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limb_q      <= '0;
      burst_q     <= '0;
      done_q      <= 1'b0;
      settle_q    <= '0;
      mod_req_q   <= 1'b0;
      mod_wait_q  <= 1'b0;
      mod_index_q <= '0;
      mod_q       <= '0;
      mod_ded_q   <= 1'b0;
    end else begin
      mod_req_q  <= 1'b0;
      mod_wait_q <= mod_req_q;

      if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end

      if (mod_wait_q) begin
        mod_q     <= '{q: mod_rd_rsp_i.entry.q, mu: mod_rd_rsp_i.entry.mu,
                       k: mod_rd_rsp_i.entry.k, index: mod_index_q};
        mod_ded_q <= mod_rd_rsp_i.ded || !mod_rd_rsp_i.valid;
      end

      if (start) begin
        limb_q      <= srv_state_i.limb;
        burst_q     <= '0;
        done_q      <= 1'b0;
        settle_q    <= SettleW'(2);
        mod_req_q   <= 1'b1;
        mod_index_q <= srv_step_i.first_mod + ModIdxW'(srv_state_i.limb);
      end else if (fire) begin
        if (!is_trailer) begin
          burst_q <= burst_q + 1'b1;
        end else begin
          done_q <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Record write-back
  // ===========================================================================

  // The quads have stepped past the trailer when the issue stage takes it,
  // so their indices are the start of the next limb.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_o <= '0;
    end else begin
      wb_o.valid <= act_q && end_i;
      if (act_q && end_i) begin
        wb_o.idx   <= rec_idx_q;
        wb_o.done  <= stop_i || last_limb;
        wb_o.state <= '{limb: limb_q + 1'b1, mem_index: mem_index, reg_index: reg_index,
                        prev_ent: end_ent_i};
      end
    end
  end

  // ===========================================================================
  // Stage 1: quad outputs
  // ===========================================================================

  logic                  s1_valid_q;
  wr_kind_e              s1_kind_q;
  logic                  s1_first_q;
  logic                  s1_check_q;
  logic [LimbW-1:0]      s1_limb_q;
  logic [BurstIdxW-1:0]  s1_burst_q;
  logic [MemAddrW-1:0]   s1_mem_q;
  logic [BlkW-1:0]       s1_blk_q;
  logic                  s2_free;
  logic                  s1_adv;

  assign s1_adv  = s1_valid_q && s2_free;
  assign s1_free = !s1_valid_q || s1_adv;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (end_i) begin
      s1_valid_q <= 1'b0;
    end else if (fire) begin
      s1_valid_q <= 1'b1;
    end else if (s1_adv) begin
      s1_valid_q <= 1'b0;
    end
  end

  // GRANULE 0 checks the region of the whole limb at its first burst
  always_ff @(posedge clk_i) begin
    if (fire) begin
      s1_kind_q  <= is_trailer ? KindTrailer : KindData;
      s1_first_q <= (burst_q == '0);
      s1_check_q <= !is_trailer && (step_q.granule_burst || (burst_q == '0));
      s1_limb_q  <= limb_q;
      s1_burst_q <= burst_q;
      s1_mem_q   <= mem_addr;
      s1_blk_q   <= reg_addr;
    end
  end

  // ===========================================================================
  // Stage 2: burst offsets
  // ===========================================================================

  logic                  s2_valid_q;
  wr_kind_e              s2_kind_q;
  logic                  s2_first_q;
  logic                  s2_check_q;
  logic [LimbW-1:0]      s2_limb_q;
  logic [DataIdxW-1:0]   s2_bidx_q;
  logic [MemAddrW-1:0]   s2_mem_q;
  logic [BlkW-1:0]       s2_blk_q;
  logic [BlkW:0]         s2_blk_end_q;
  logic                  s3_free;
  logic                  s2_adv;
  logic [BurstIdxW-1:0]  burst_offset;
  logic [BurstIdxW-1:0]  granule_blks;

  assign s2_adv       = s2_valid_q && s3_free;
  assign s2_free      = !s2_valid_q || s2_adv;
  assign burst_offset = step_q.granule_burst ? '0 : s1_burst_q;
  assign granule_blks = step_q.granule_burst ? BurstIdxW'(1) : bursts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (end_i) begin
      s2_valid_q <= 1'b0;
    end else if (s1_adv) begin
      s2_valid_q <= 1'b1;
    end else if (s2_adv) begin
      s2_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_adv) begin
      s2_kind_q    <= s1_kind_q;
      s2_first_q   <= s1_first_q;
      s2_check_q   <= s1_check_q;
      s2_limb_q    <= s1_limb_q;
      s2_bidx_q    <= s1_burst_q[DataIdxW-1:0];
      s2_mem_q     <= s1_mem_q + (MemAddrW'(burst_offset) << 10);
      s2_blk_q     <= s1_blk_q + BlkW'(burst_offset);
      s2_blk_end_q <= (BlkW + 1)'(s1_blk_q) + (BlkW + 1)'(granule_blks);
    end
  end

  // ===========================================================================
  // Stage 3: window, region and modulus checks
  // ===========================================================================

  logic                  cand_valid_q;
  st_cand_t              cand_q;
  logic [KibW-1:0]       s2_kib;
  logic                  window_ok;
  logic                  region_ok;
  logic                  modulus_ok;
  logic [RelAddrW-1:0]   rel_addr;
  logic [7:0]            cause;
  logic [63:0]           detail;
  // only the two skew bits of the first bank of each half row are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BankW-1:0]      bank0;
  logic [BankW-1:0]      bank1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s3_free    = !cand_valid_q || cand_take_i;
  assign s2_kib     = s2_mem_q[MemAddrW-1:10];
  assign window_ok  = (s2_kib >= KibW'(step_q.window_base_kib)) && (s2_kib < window_end_q);
  assign region_ok  = !s2_check_q || (s2_blk_end_q <= (BlkW + 1)'(region_blks_q));
  assign modulus_ok = !(s2_first_q && (s2_kind_q == KindData)) || !mod_ded_q;
  assign rel_addr   = {s2_blk_q[RelAddrW-BlkShift-1:0], BlkShift'(0)};
  assign bank0      = vz_skew_bank(rel_addr);
  assign bank1      = vz_skew_bank(rel_addr | RelAddrW'(NumBanks));

  always_comb begin
    cause  = CauseNone;
    detail = 64'(s2_mem_q);
    if (!modulus_ok) begin
      cause  = CauseModDed;
      detail = 64'(mod_q.index);
    end else if (!region_ok) begin
      cause  = CauseRegion;
      detail = 64'(s2_blk_q) << BlkShift;
    end else if (!window_ok) begin
      cause = CauseWindow;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else if (end_i) begin
      cand_valid_q <= 1'b0;
    end else if (s2_adv) begin
      cand_valid_q <= 1'b1;
    end else if (cand_take_i) begin
      cand_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_adv) begin
      cand_q.kind      <= s2_kind_q;
      cand_q.first     <= s2_first_q && (s2_kind_q == KindData);
      cand_q.limb      <= s2_limb_q;
      cand_q.bidx      <= s2_bidx_q;
      cand_q.addr      <= s2_mem_q[AxiAddrW-1:0];
      cand_q.row       <= vz_spad_row(step_q.region_base, rel_addr);
      cand_q.skew0     <= bank0[BankW-1-:SkewW];
      cand_q.skew1     <= bank1[BankW-1-:SkewW];
      cand_q.cause     <= cause;
      cand_q.detail    <= detail;
      cand_q.modulus   <= mod_q;
    end
  end

  assign cand_valid_o = cand_valid_q;
  assign cand_o       = cand_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_head_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    act_q && !end_i |=> $stable(step_q) && act_q);

  a_start_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> !act_q);

  a_limb_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> srv_state_i.limb < srv_step_i.limb_count);

  a_end_trailer: assert property (@(posedge clk_i) disable iff (!rst_ni)
    act_q && end_i && !stop_i |-> done_q);

  a_mod_rsp: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mod_wait_q |-> mod_rd_rsp_i.valid);

  a_log_n: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> srv_step_i.log_n inside {[LogNW'(LogNMin) : LogNW'(LogNMax)]});

  a_limb_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> (srv_step_i.limb_count != '0) && (32'(srv_step_i.limb_count) <= MaxLimbs));

  a_mem_aligned: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> srv_step_i.mem_base[9:0] == '0);

  a_end_active: assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_i |-> act_q);

  a_cand_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_q && !cand_take_i && !end_i |=> cand_valid_q && $stable(cand_q));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
