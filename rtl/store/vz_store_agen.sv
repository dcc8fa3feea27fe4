// =============================================================================
// vz_store_agen.sv : STORE burst addresses, chaining and run-time checks
// =============================================================================

module vz_store_agen
  import vz_pkg::*;
  import vz_store_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,

  // step queue head
  input  logic               head_valid_i,
  input  logic               head_kill_i,
  input  st_step_t           head_i,
  output logic               pop_o,

  // active step, ended by the issue stage
  output logic               act_valid_o,
  input  logic               end_i,
  output step_tag_t          start_o,

  // producer progress and modulus lookup
  output prog_query_t        prog_query_o,
  input  logic [LimbW-1:0]   prog_count_i,
  output mod_rd_req_t        mod_rd_req_o,
  input  mod_rd_rsp_t        mod_rd_rsp_i,

  // checked bursts
  output logic               cand_valid_o,
  output st_cand_t           cand_o,
  input  logic               cand_take_i
);

  localparam int unsigned SettleW = 2;

  // ===========================================================================
  // Step start and end
  // ===========================================================================

  logic                  act_q;
  logic                  start;
  logic                  drop;
  logic [BurstIdxW-1:0]  bursts_q;
  logic [BlkW-1:0]       region_blks_q;
  logic [KibW-1:0]       window_end_q;
  logic [3:0]            size_shift;

  assign size_shift = 4'(head_i.log_n - LogNW'(BlkShift));
  assign start      = !act_q && head_valid_i && !head_kill_i;
  assign drop       = !act_q && head_valid_i && head_kill_i;
  assign pop_o      = drop || (act_q && end_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q         <= 1'b0;
      bursts_q      <= '0;
      region_blks_q <= '0;
      window_end_q  <= '0;
      start_o       <= '0;
    end else begin
      start_o <= '0;
      if (start) begin
        act_q         <= 1'b1;
        bursts_q      <= BurstIdxW'(1) << size_shift;
        region_blks_q <= BlkW'(head_i.region_slots) << size_shift;
        window_end_q  <= KibW'(head_i.window_base_kib) + KibW'(head_i.window_len_kib);
        start_o       <= '{valid: 1'b1, job: head_i.job, attempt: head_i.attempt,
                           step: head_i.step};
      end else if (act_q && end_i) begin
        act_q <= 1'b0;
      end
    end
  end

  assign act_valid_o = act_q;

  // ===========================================================================
  // Address quads
  // ===========================================================================

  logic                  mem_advance;
  logic                  reg_advance;
  logic [MemAddrW-1:0]   mem_addr;
  logic [BlkW-1:0]       reg_addr;
  logic [WordW-1:0]      mem_index_unused;
  logic [WordW-1:0]      reg_index_unused;

  vz_agu #(
    .BaseW  (MemAddrW),
    .IndexW (WordW),
    .Shift  (10)
  ) u_mem_agu (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .load_i    (start),
    .base_i    (MemAddrW'(head_i.mem_base)),
    .index_i   (head_i.mem_index),
    .incr_i    (head_i.mem_incr),
    .mode_i    (head_i.mem_mode),
    .rc_bits_i (head_i.mem_rc_bits),
    .mod_len_i (head_i.mem_mod_len),
    .advance_i (mem_advance),
    .addr_o    (mem_addr),
    .index_o   (mem_index_unused)
  );

  vz_agu #(
    .BaseW  (BlkW),
    .IndexW (WordW),
    .Shift  (0)
  ) u_reg_agu (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .load_i    (start),
    .base_i    (BlkW'(head_i.reg_base)),
    .index_i   (head_i.reg_index),
    .incr_i    (head_i.reg_incr),
    .mode_i    (head_i.reg_mode),
    .rc_bits_i (head_i.reg_rc_bits),
    .mod_len_i (head_i.reg_mod_len),
    .advance_i (reg_advance),
    .addr_o    (reg_addr),
    .index_o   (reg_index_unused)
  );

  // ===========================================================================
  // Limb sequencing
  // ===========================================================================

  // Each limb waits two cycles after it is entered: the modulus lookup
  // returns and the producer count is compared against the new limb index.
  logic [LimbW-1:0]      limb_q;
  logic [BurstIdxW-1:0]  burst_q;
  logic                  done_q;
  logic [SettleW-1:0]    settle_q;
  logic                  chain_q;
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
  assign last_limb  = (limb_q == head_i.limb_count - 1'b1);
  assign can_fire   = act_q && !end_i && !done_q && (settle_q == '0) &&
                      ((burst_q != '0) || chain_q);
  assign fire       = can_fire && s1_free;

  // GRANULE 1 steps both quads per data burst and the memory quad per trailer
  assign mem_advance = fire && (head_i.granule_burst || is_trailer);
  assign reg_advance = fire && (head_i.granule_burst ? !is_trailer : is_trailer);

  assign prog_query_o = '{job: head_i.job, step: head_i.producer};
  assign mod_rd_req_o = '{valid: mod_req_q, index: mod_index_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limb_q      <= '0;
      burst_q     <= '0;
      done_q      <= 1'b0;
      settle_q    <= '0;
      chain_q     <= 1'b0;
      mod_req_q   <= 1'b0;
      mod_wait_q  <= 1'b0;
      mod_index_q <= '0;
      mod_q       <= '0;
      mod_ded_q   <= 1'b0;
    end else begin
      mod_req_q  <= 1'b0;
      mod_wait_q <= mod_req_q;
      chain_q    <= !head_i.has_producer || head_i.sync_whole || (prog_count_i > limb_q);

      if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end

      if (mod_wait_q) begin
        mod_q     <= '{q: mod_rd_rsp_i.entry.q, mu: mod_rd_rsp_i.entry.mu,
                       k: mod_rd_rsp_i.entry.k, index: mod_index_q};
        mod_ded_q <= mod_rd_rsp_i.ded || !mod_rd_rsp_i.valid;
      end

      if (start) begin
        limb_q      <= '0;
        burst_q     <= '0;
        done_q      <= 1'b0;
        settle_q    <= SettleW'(2);
        mod_req_q   <= 1'b1;
        mod_index_q <= head_i.first_mod;
      end else if (fire) begin
        if (!is_trailer) begin
          burst_q <= burst_q + 1'b1;
        end else begin
          burst_q <= '0;
          if (last_limb) begin
            done_q <= 1'b1;
          end else begin
            limb_q      <= limb_q + 1'b1;
            settle_q    <= SettleW'(2);
            mod_req_q   <= 1'b1;
            mod_index_q <= head_i.first_mod + ModIdxW'(limb_q + 1'b1);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 1: quad outputs
  // ===========================================================================

  logic                  s1_valid_q;
  wr_kind_e              s1_kind_q;
  logic                  s1_first_q;
  logic                  s1_last_q;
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
      s1_last_q  <= is_trailer && last_limb;
      s1_check_q <= !is_trailer && (head_i.granule_burst || (burst_q == '0));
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
  logic                  s2_last_q;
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
  assign burst_offset = head_i.granule_burst ? '0 : s1_burst_q;
  assign granule_blks = head_i.granule_burst ? BurstIdxW'(1) : bursts_q;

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
      s2_last_q    <= s1_last_q;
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
  assign window_ok  = (s2_kib >= KibW'(head_i.window_base_kib)) && (s2_kib < window_end_q);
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
      cand_q.last_step <= s2_last_q;
      cand_q.limb      <= s2_limb_q;
      cand_q.bidx      <= s2_bidx_q;
      cand_q.addr      <= s2_mem_q[AxiAddrW-1:0];
      cand_q.row       <= vz_spad_row(head_i.region_base, rel_addr);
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
    act_q && !end_i |=> $stable(head_i) && head_valid_i);

  a_mod_rsp: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mod_wait_q |-> mod_rd_rsp_i.valid);

  a_log_n: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> head_i.log_n inside {[LogNW'(LogNMin) : LogNW'(LogNMax)]});

  a_limb_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> (head_i.limb_count != '0) && (32'(head_i.limb_count) <= MaxLimbs));

  a_mem_aligned: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> head_i.mem_base[9:0] == '0);

  a_end_active: assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_i |-> act_q);

  a_cand_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_q && !cand_take_i && !end_i |=> cand_valid_q && $stable(cand_q));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
