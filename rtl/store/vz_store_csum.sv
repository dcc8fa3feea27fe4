// =============================================================================
// vz_store_csum.sv : limb trailer checksum accumulators
// =============================================================================

module vz_store_csum
  import vz_pkg::*;
  import vz_store_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // row groups as read
  input  logic                                  grp_valid_i,
  // the port of the group is not needed for its checksum
  /* verilator lint_off UNUSEDSIGNAL */
  input  st_rdtag_t                             grp_tag_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [GroupBeats-1:0][AxiDataW-1:0]   grp_data_i,

  // accumulator life
  input  st_acc_open_t                          open_i,
  input  st_acc_close_t                         close_i,
  input  logic                                  drop_i,
  input  logic [AccW-1:0]                       drop_acc_i,
  output logic [NumAcc-1:0]                     free_o,

  // trailers to the ports
  output st_trl_t [NumAcc-1:0]                  trl_o,
  input  logic [AxiPorts-1:0]                   trl_take_i,
  input  logic [AxiPorts-1:0][AccW-1:0]         trl_acc_i
);

  // ===========================================================================
  // Group contributions
  // ===========================================================================

  logic [GroupBeats-1:0][BeatWords-1:0][WordW-1:0] words;
  logic [GroupIdxW-1:0] group_index;
  logic                 add_valid;
  logic [CsumW-1:0]     add_sum;
  logic [AccW-1:0]      add_acc;

  // group index within the limb: 16*burst + 8*half + group
  assign words       = grp_data_i;
  assign group_index = {grp_tag_i.req.bidx, grp_tag_i.req.half, 2'b0, grp_tag_i.req.group};

  vz_store_csum_tree u_tree (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (grp_valid_i),
    .in_words_i  (words),
    .in_index_i  (group_index),
    .in_acc_i    (grp_tag_i.req.acc),
    .out_valid_o (add_valid),
    .out_sum_o   (add_sum),
    .out_acc_o   (add_acc)
  );

  // ===========================================================================
  // Accumulators
  // ===========================================================================

  logic [NumAcc-1:0]                 busy_q;
  logic [NumAcc-1:0]                 closed_q;
  logic [NumAcc-1:0]                 want_q;
  logic [NumAcc-1:0]                 done_q;
  logic [NumAcc-1:0]                 reducing_q;
  logic [NumAcc-1:0][GroupCntW-1:0]  expect_q;
  logic [NumAcc-1:0][GroupCntW-1:0]  got_q;
  logic [NumAcc-1:0][CsumW-1:0]      sum_q;
  st_mod_t [NumAcc-1:0]              mod_q;
  logic [NumAcc-1:0][LogNW-1:0]      log_n_q;
  logic [NumAcc-1:0][WordW-1:0]      checksum_q;
  logic [NumAcc-1:0]                 complete;
  logic [NumAcc-1:0]                 ready;
  logic [NumAcc-1:0]                 taken;
  logic [AccW-1:0]                   red_sel;
  logic                              red_start;
  logic                              red_ready;
  logic                              red_done;
  logic [AccW-1:0]                   red_acc;
  logic [WordW-1:0]                  red_r;

  // a trailer dropped by the fence frees its accumulator like a sent one
  always_comb begin
    taken = '0;
    if (drop_i) begin
      taken[drop_acc_i] = 1'b1;
    end
    for (int p = 0; p < AxiPorts; p++) begin
      if (trl_take_i[p]) begin
        taken[trl_acc_i[p]] = 1'b1;
      end
    end
  end

  always_comb begin
    red_sel = '0;
    for (int a = NumAcc - 1; a >= 0; a--) begin
      complete[a] = closed_q[a] && (got_q[a] == expect_q[a]);
      ready[a]    = busy_q[a] && complete[a] && want_q[a] && !done_q[a] && !reducing_q[a];
      if (ready[a]) begin
        red_sel = AccW'(a);
      end
    end
  end

  assign red_start = |ready && red_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      closed_q   <= '0;
      want_q     <= '0;
      done_q     <= '0;
      reducing_q <= '0;
      expect_q   <= '0;
      got_q      <= '0;
    end else begin
      for (int a = 0; a < NumAcc; a++) begin
        if (open_i.valid && (open_i.acc == AccW'(a))) begin
          busy_q[a]     <= 1'b1;
          closed_q[a]   <= 1'b0;
          done_q[a]     <= 1'b0;
          got_q[a]      <= '0;
        end else begin
          if (add_valid && (add_acc == AccW'(a))) begin
            got_q[a] <= got_q[a] + 1'b1;
          end
          if (close_i.valid && (close_i.acc == AccW'(a))) begin
            closed_q[a] <= 1'b1;
            want_q[a]   <= close_i.trailer;
            expect_q[a] <= close_i.groups;
          end
          // an accumulator without a trailer frees once its reads are in
          if (taken[a] || (busy_q[a] && complete[a] && !want_q[a])) begin
            busy_q[a] <= 1'b0;
          end
        end
      end

      if (red_start) begin
        reducing_q[red_sel] <= 1'b1;
      end
      if (red_done) begin
        reducing_q[red_acc] <= 1'b0;
        done_q[red_acc]     <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < NumAcc; a++) begin
      if (open_i.valid && (open_i.acc == AccW'(a))) begin
        sum_q[a]   <= '0;
        mod_q[a]   <= open_i.modulus;
        log_n_q[a] <= open_i.log_n;
      end else if (add_valid && (add_acc == AccW'(a))) begin
        sum_q[a] <= sum_q[a] + add_sum;
      end
    end
    if (red_done) begin
      checksum_q[red_acc] <= red_r;
    end
  end

  // ===========================================================================
  // Reduction
  // ===========================================================================

  vz_csum_reduce #(
    .SumW (CsumW),
    .TagW (AccW)
  ) u_reduce (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (red_start),
    .in_ready_o  (red_ready),
    .in_tag_i    (red_sel),
    .in_sum_i    (sum_q[red_sel]),
    .in_q_i      (mod_q[red_sel].q),
    .in_mu_i     (mod_q[red_sel].mu),
    .in_k_i      (mod_q[red_sel].k),
    .out_valid_o (red_done),
    .out_tag_o   (red_acc),
    .out_r_o     (red_r)
  );

  always_comb begin
    for (int a = 0; a < NumAcc; a++) begin
      free_o[a] = !busy_q[a];
      trl_o[a]  = '{valid: busy_q[a] && done_q[a], checksum: checksum_q[a],
                    mod_index: mod_q[a].index, log_n: log_n_q[a]};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_open_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_i.valid |-> !busy_q[open_i.acc]);

  a_close_busy: assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_i.valid |-> (busy_q[close_i.acc] || open_i.valid) && !closed_q[close_i.acc]);

  a_add_busy: assert property (@(posedge clk_i) disable iff (!rst_ni)
    add_valid |-> busy_q[add_acc]);

  for (genvar a = 0; a < NumAcc; a++) begin : g_acc_check
    a_got_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q[a] && closed_q[a] |-> got_q[a] <= expect_q[a]);
  end

  a_take_done: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (taken & ~(busy_q & done_q)) == '0);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
