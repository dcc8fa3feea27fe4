// =============================================================================
// vz_load_limbs.sv : per-limb beat counts, checksum sums and trailers
// =============================================================================

module vz_load_limbs
  import vz_pkg::*;
  import vz_load_pkg::*;
(
  input  logic                                      clk_i,
  input  logic                                      rst_ni,

  // limb opening
  input  logic          [NumCtx-1:0]                clear_i,
  input  logic                                      open_valid_i,
  input  logic          [EntryW-1:0]                open_entry_i,
  input  logic          [LimbW-1:0]                 open_limb_i,
  input  logic          [ModIdxW-1:0]               open_mod_i,
  input  logic          [LogNW-1:0]                 open_log_n_i,
  // MAX_LOG_N and VALID were checked at validation
  /* verilator lint_off UNUSEDSIGNAL */
  input  mod_entry_t                                open_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // beats from the ports
  input  load_sum_in_t  [AxiPorts-1:0]              sum_i,
  input  load_range_t   [AxiPorts-1:0]              range_i,
  input  load_contrib_t [AxiPorts-1:0]              contrib_i,
  input  load_trl_t     [AxiPorts-1:0]              trl_i,
  input  logic          [AxiPorts-1:0][EntryW-1:0]  q_entry_i,
  output logic          [AxiPorts-1:0][WordW-1:0]   q_o,

  // scratchpad writes granted
  input  logic          [NumGroups-1:0]             wr_valid_i,
  input  logic          [NumGroups-1:0][EntryW-1:0] wr_entry_i,

  // reduction
  output logic          [NumEntries-1:0]            ready_o,
  input  logic                                      red_go_i,
  input  logic          [EntryW-1:0]                red_entry_i,
  output logic          [AccW-1:0]                  red_acc_o,
  output logic          [WordW-1:0]                 red_q_o,
  output logic          [MuW-1:0]                   red_mu_o,
  output logic          [KW-1:0]                    red_k_o,
  input  logic                                      res_valid_i,
  input  logic          [EntryW-1:0]                res_entry_i,
  input  logic          [WordW-1:0]                 res_value_i,

  // verdicts and release
  output logic          [NumEntries-1:0]            passed_o,
  output load_err_t                                 verdict_o,
  input  logic                                      free_i,
  input  logic          [EntryW-1:0]                free_entry_i,
  output logic          [NumCtx-1:0]                quiet_o
);

  // verilog_format: off
  localparam int unsigned PairW = ContribW + 1;
  localparam int unsigned IncNW = 3;
  // verilog_format: on

  typedef struct packed {
    logic [LimbW-1:0]     limb;
    logic [ModIdxW-1:0]   mod_index;
    logic [LogNW-1:0]     log_n;
    logic [LimbBeatW-1:0] beats;
    logic [WordW-1:0]     q;
    logic [MuW-1:0]       mu;
    logic [KW-1:0]        k;
    logic [WordW-1:0]     trl_checksum;
    logic [ModIdxW-1:0]   trl_mod_index;
    logic [LogNW-1:0]     trl_log_n;
  } entry_t;

  logic   [NumEntries-1:0]                 open_q;
  logic   [NumEntries-1:0]                 trl_valid_q;
  logic   [NumEntries-1:0]                 range_bad_q;
  logic   [NumEntries-1:0]                 red_busy_q;
  logic   [NumEntries-1:0]                 passed_q;
  logic   [NumEntries-1:0][LimbBeatW-1:0]  rx_cnt_q;
  logic   [NumEntries-1:0][LimbBeatW-1:0]  acc_cnt_q;
  logic   [NumEntries-1:0][LimbBeatW-1:0]  wr_base_q;
  logic   [NumEntries-1:0][IncNW:0]        wr_last_q;
  logic   [NumEntries-1:0][AccW-1:0]       acc_q;
  logic   [NumEntries-1:0][1:0][PairW-1:0] inc_q;
  logic   [NumEntries-1:0][IncNW-1:0]      inc_n_q;
  entry_t [NumEntries-1:0]                 entry_q;

  // ===========================================================================
  // Per-entry events
  // ===========================================================================

  logic      [NumEntries-1:0][1:0][PairW-1:0] inc_d;
  logic      [NumEntries-1:0][IncNW-1:0]      inc_n_d;
  logic      [NumEntries-1:0][IncNW-1:0]      rx_n;
  logic      [NumEntries-1:0][IncNW:0]        wr_n;
  logic      [NumEntries-1:0]                 range_hit;
  logic      [NumEntries-1:0]                 trl_hit;
  load_trl_t [NumEntries-1:0]                 trl_sel;

  // The two contributions of a port pair are added once, when they belong
  // to the same entry, so that each entry only selects its pair values.
  typedef struct packed {
    logic              valid;
    logic [EntryW-1:0] entry;
    logic [PairW-1:0]  value;
  } pair_t;

  pair_t [1:0][1:0] pair;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      load_contrib_t first;
      load_contrib_t second;
      logic          merge;
      first         = contrib_i[2*h];
      second        = contrib_i[2*h+1];
      merge         = first.valid && second.valid && (first.entry == second.entry);
      pair[h][0]    = '{valid: first.valid, entry: first.entry, value: PairW'(first.value)};
      pair[h][1]    = '{valid: second.valid && !merge, entry: second.entry,
                        value: PairW'(second.value)};
      if (merge) begin
        pair[h][0].value = PairW'(first.value) + PairW'(second.value);
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      inc_d[e]     = '0;
      inc_n_d[e]   = '0;
      rx_n[e]      = '0;
      wr_n[e]      = '0;
      range_hit[e] = 1'b0;
      trl_hit[e]   = 1'b0;
      trl_sel[e]   = '0;
      for (int unsigned p = 0; p < AxiPorts; p++) begin
        if (contrib_i[p].valid && (contrib_i[p].entry == EntryW'(e))) begin
          inc_n_d[e] = inc_n_d[e] + 1'b1;
        end
        if (sum_i[p].valid && (sum_i[p].entry == EntryW'(e))) begin
          rx_n[e] = rx_n[e] + 1'b1;
        end
        if (range_i[p].valid && range_i[p].bad && (range_i[p].entry == EntryW'(e))) begin
          range_hit[e] = 1'b1;
        end
        if (trl_i[p].valid && (trl_i[p].entry == EntryW'(e))) begin
          trl_hit[e] = 1'b1;
          trl_sel[e] = trl_i[p];
        end
      end
      for (int unsigned g = 0; g < NumGroups; g++) begin
        if (wr_valid_i[g] && (wr_entry_i[g] == EntryW'(e))) begin
          wr_n[e] = wr_n[e] + 1'b1;
        end
      end
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned k = 0; k < 2; k++) begin
          if (pair[h][k].valid && (pair[h][k].entry == EntryW'(e))) begin
            inc_d[e][h] |= pair[h][k].value;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Scratchpad write counts
  // ===========================================================================

  // The write grants come from the scratchpad late in the cycle, so the beats
  // granted in one cycle are held as their number in wr_last_q and added to
  // wr_base_q in the next. The write count of an entry is the sum of both.
  logic [NumEntries-1:0][LimbBeatW-1:0] wr_cnt;

  for (genvar e = 0; e < NumEntries; e++) begin : gen_wr_cnt
    assign wr_cnt[e] = wr_base_q[e] + LimbBeatW'(wr_last_q[e]);
  end

  // ===========================================================================
  // Entry state
  // ===========================================================================

  logic [NumEntries-1:0] open_hit;
  logic [NumEntries-1:0] free_hit;
  logic [NumEntries-1:0] res_hit;
  logic [NumEntries-1:0] go_hit;
  logic                  verdict_ok;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      open_hit[e] = open_valid_i && (open_entry_i == EntryW'(e));
      free_hit[e] = free_i && (free_entry_i == EntryW'(e));
      res_hit[e]  = res_valid_i && (res_entry_i == EntryW'(e));
      go_hit[e]   = red_go_i && (red_entry_i == EntryW'(e));
    end
  end

  // Two-stage accumulation: the port contributions of one cycle are added in
  // pairs per entry, and both pairs go into the 64-bit sum the cycle after.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      trl_valid_q <= '0;
      range_bad_q <= '0;
      red_busy_q  <= '0;
      passed_q    <= '0;
      rx_cnt_q    <= '0;
      acc_cnt_q   <= '0;
      wr_base_q   <= '0;
      wr_last_q   <= '0;
      acc_q       <= '0;
      inc_q       <= '0;
      inc_n_q     <= '0;
    end else begin
      inc_q   <= inc_d;
      inc_n_q <= inc_n_d;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (open_hit[e]) begin
          open_q[e]      <= 1'b1;
          trl_valid_q[e] <= 1'b0;
          range_bad_q[e] <= 1'b0;
          red_busy_q[e]  <= 1'b0;
          passed_q[e]    <= 1'b0;
          rx_cnt_q[e]    <= '0;
          acc_cnt_q[e]   <= '0;
          wr_base_q[e]   <= '0;
          wr_last_q[e]   <= '0;
          acc_q[e]       <= '0;
        end else begin
          rx_cnt_q[e]  <= rx_cnt_q[e] + LimbBeatW'(rx_n[e]);
          acc_cnt_q[e] <= acc_cnt_q[e] + LimbBeatW'(inc_n_q[e]);
          wr_base_q[e] <= wr_cnt[e];
          wr_last_q[e] <= wr_n[e];
          acc_q[e]     <= acc_q[e] + AccW'(inc_q[e][0]) + AccW'(inc_q[e][1]);
          if (trl_hit[e]) begin
            trl_valid_q[e] <= 1'b1;
          end
          if (range_hit[e]) begin
            range_bad_q[e] <= 1'b1;
          end
          if (go_hit[e]) begin
            red_busy_q[e] <= 1'b1;
          end else if (res_hit[e]) begin
            red_busy_q[e] <= 1'b0;
          end
          if (res_hit[e] && verdict_ok) begin
            passed_q[e] <= 1'b1;
          end
          if (free_hit[e] || clear_i[e>>WinW]) begin
            open_q[e]   <= 1'b0;
            passed_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (open_hit[e]) begin
        entry_q[e].limb      <= open_limb_i;
        entry_q[e].mod_index <= open_mod_i;
        entry_q[e].log_n     <= open_log_n_i;
        entry_q[e].beats     <= LimbBeatW'(1) << (open_log_n_i - LogNW'(BeatIdxW));
        entry_q[e].q         <= open_rsp_i.q;
        entry_q[e].mu        <= open_rsp_i.mu;
        entry_q[e].k         <= open_rsp_i.k;
      end else if (trl_hit[e]) begin
        entry_q[e].trl_checksum  <= trl_sel[e].checksum;
        entry_q[e].trl_mod_index <= trl_sel[e].mod_index;
        entry_q[e].trl_log_n     <= trl_sel[e].log_n;
      end
    end
  end

  // ===========================================================================
  // Lookups
  // ===========================================================================

  for (genvar p = 0; p < AxiPorts; p++) begin : gen_q
    assign q_o[p] = entry_q[q_entry_i[p]].q;
  end

  for (genvar e = 0; e < NumEntries; e++) begin : gen_ready
    assign ready_o[e] = open_q[e] && trl_valid_q[e] && !red_busy_q[e] && !passed_q[e] &&
                        (acc_cnt_q[e] == entry_q[e].beats) && (wr_cnt[e] == entry_q[e].beats);
  end

  assign passed_o  = passed_q;
  assign red_acc_o = acc_q[red_entry_i];
  assign red_q_o   = entry_q[red_entry_i].q;
  assign red_mu_o  = entry_q[red_entry_i].mu;
  assign red_k_o   = entry_q[red_entry_i].k;

  // A context is quiet when every beat it received has been summed and
  // written and no reduction of it is running.
  always_comb begin
    quiet_o = '1;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if ((rx_cnt_q[e] != acc_cnt_q[e]) || (rx_cnt_q[e] != wr_cnt[e]) || red_busy_q[e] ||
          (inc_n_q[e] != '0)) begin
        quiet_o[e>>WinW] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Verdict
  // ===========================================================================

  // the range check is reported first, then the trailer, then the checksum
  // the verdict reads only the check fields of the entry
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t res_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   trl_match;

  assign res_entry  = entry_q[res_entry_i];
  assign trl_match  = (res_entry.trl_mod_index == res_entry.mod_index) &&
                      (res_entry.trl_log_n == res_entry.log_n);
  assign verdict_ok = !range_bad_q[res_entry_i] && trl_match &&
                      (res_value_i == res_entry.trl_checksum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_o <= '0;
    end else begin
      verdict_o.valid  <= res_valid_i && !verdict_ok;
      verdict_o.stream <= StreamW'(res_entry_i[EntryW-1:WinW]);
      verdict_o.limb   <= res_entry.limb;
      if (range_bad_q[res_entry_i]) begin
        verdict_o.cause  <= CauseLoadRange;
        verdict_o.detail <= 64'(res_entry.q);
      end else if (!trl_match) begin
        verdict_o.cause  <= CauseTrailer;
        verdict_o.detail <= {16'h0, 3'h0, res_entry.log_n, 2'h0, res_entry.mod_index,
                             16'h0, 3'h0, res_entry.trl_log_n, 2'h0, res_entry.trl_mod_index};
      end else begin
        verdict_o.cause  <= CauseLoadChecksum;
        verdict_o.detail <= {res_value_i, res_entry.trl_checksum};
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // write count as one register that adds the grants of its own cycle
  logic [NumEntries-1:0][LimbBeatW-1:0] wr_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_cnt_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        wr_cnt_q[e] <= open_hit[e] ? '0 : wr_cnt_q[e] + LimbBeatW'(wr_n[e]);
      end
    end
  end

  a_ctrl_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({open_valid_i, red_go_i, res_valid_i, free_i, wr_valid_i}));

  a_open_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_valid_i |-> !open_q[open_entry_i]);

  a_go_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    red_go_i |-> ready_o[red_entry_i]);

  a_res_busy: assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_valid_i |-> red_busy_q[res_entry_i]);

  a_free_passed: assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_i |-> passed_q[free_entry_i]);

  for (genvar e = 0; e < NumEntries; e++) begin : gen_entry_asserts
    a_rx_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q[e] |-> rx_cnt_q[e] <= entry_q[e].beats);

    a_wr_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q[e] |-> wr_cnt[e] <= rx_cnt_q[e]);

    a_wr_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_cnt[e] == wr_cnt_q[e]);

    a_trl_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
      trl_hit[e] |-> open_q[e] && !trl_valid_q[e]);

    a_beats_open: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rx_n[e] != '0) |-> open_q[e]);
  end

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
