// =============================================================================
// vz_load_key_win.sv : key limb windows, range check and checksums
// =============================================================================

module vz_load_key_win
  import vz_pkg::*;
  import vz_load_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   take_i,
  input  logic                                   run_i,

  // window opening
  input  logic                                   open_done_i,
  input  logic       [LimbW-1:0]                 open_limb_i,
  input  logic       [ModIdxW-1:0]               open_mod_i,
  // MAX_LOG_N and VALID were checked at validation
  /* verilator lint_off UNUSEDSIGNAL */
  input  mod_entry_t                             open_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // beats from the ports
  // response errors are reported by the ports themselves
  /* verilator lint_off UNUSEDSIGNAL */
  input  load_side_t [AxiPorts-1:0]              side_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic       [AxiPorts-1:0][KeyBurstW-1:0] side_burst_i,
  output logic       [AxiPorts-1:0]              data_o,
  output logic       [KeyLimbWin-1:0][KeyIncW-1:0] inc_n_o,

  // oldest unchecked key limb
  input  logic       [KeyLimbW-1:0]              head_i,
  input  logic       [KeyPosW-1:0]               limb_beats_i,
  output logic                                   head_ready_o,
  output logic       [WordW-1:0]                 head_q_o,
  output logic       [MuW-1:0]                   head_mu_o,
  output logic       [KW-1:0]                    head_k_o,
  output logic       [KeyAccW-1:0]               head_acc_o,
  input  logic                                   red_go_i,
  input  logic                                   pass_i,

  // reduced key limb
  input  logic       [KeyLimbW-1:0]              res_entry_i,
  output key_win_t                               res_win_o,
  output logic                                   res_bad_o
);

  // verilog_format: off
  localparam int unsigned PairW = KeyContribW + 1;
  // verilog_format: on

  logic [KeyLimbW-1:0]                   open_slot;
  logic [KeyLimbWin-1:0]                 win_open_q;
  logic [KeyLimbWin-1:0]                 win_trl_q;
  logic [KeyLimbWin-1:0]                 win_bad_q;
  logic [KeyLimbWin-1:0]                 win_hold_q;
  logic [KeyLimbWin-1:0][KeyPosW-1:0]    win_cnt_q;
  logic [KeyLimbWin-1:0][KeyAccW-1:0]    win_acc_q;
  key_win_t [KeyLimbWin-1:0]             win_q;

  assign open_slot = open_limb_i[KeyLimbW-1:0];

  // ===========================================================================
  // Range check and checksum
  // ===========================================================================

  key_sum_in_t  [AxiPorts-1:0]               sum_in;
  logic         [AxiPorts-1:0][WordW-1:0]    sum_q;
  key_range_t   [AxiPorts-1:0]               range_res;
  key_contrib_t [AxiPorts-1:0]               contrib;
  logic         [AxiPorts-1:0]               key_data;
  logic         [AxiPorts-1:0]               key_trl;

  for (genvar p = 0; p < AxiPorts; p++) begin : gen_sum
    assign key_data[p] = side_i[p].valid && (side_i[p].stream == StreamW'(KeyStream)) &&
                         (side_i[p].kind == KindData);
    assign key_trl[p]  = side_i[p].valid && (side_i[p].stream == StreamW'(KeyStream)) &&
                         (side_i[p].kind == KindTrailer);

    always_comb begin
      sum_in[p]       = '0;
      sum_in[p].valid = key_data[p];
      sum_in[p].entry = side_i[p].limb[KeyLimbW-1:0];
      sum_in[p].pos   = {side_burst_i[p], side_i[p].beat};
      sum_in[p].data  = side_i[p].data;
    end

    assign sum_q[p] = win_q[side_i[p].limb[KeyLimbW-1:0]].q;

    vz_load_sum #(
      .in_t        (key_sum_in_t),
      .range_t     (key_range_t),
      .contrib_t   (key_contrib_t),
      .EntryBits   (KeyLimbW),
      .PosBits     (KeyPosW),
      .ContribBits (KeyContribW)
    ) u_sum (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_i      (sum_in[p]),
      .q_i       (sum_q[p]),
      .range_o   (range_res[p]),
      .contrib_o (contrib[p])
    );
  end

  // Contributions of one cycle are added in pairs per window, and both pairs
  // go into the 80-bit sum the cycle after.
  logic [KeyLimbWin-1:0][1:0][PairW-1:0] inc_d;
  logic [KeyLimbWin-1:0][1:0][PairW-1:0] inc_q;
  logic [KeyLimbWin-1:0][KeyIncW-1:0]    inc_n_d;
  logic [KeyLimbWin-1:0][KeyIncW-1:0]    inc_n_q;
  logic [KeyLimbWin-1:0]                 range_hit;
  logic [KeyLimbWin-1:0]                 trl_hit;
  logic [KeyLimbWin-1:0][2*WordW-1:0]    trl_sel;

  always_comb begin
    logic [AxiPorts-1:0][KeyContribW-1:0] masked;
    for (int unsigned e = 0; e < KeyLimbWin; e++) begin
      masked       = '0;
      inc_n_d[e]   = '0;
      range_hit[e] = 1'b0;
      trl_hit[e]   = 1'b0;
      trl_sel[e]   = '0;
      for (int unsigned p = 0; p < AxiPorts; p++) begin
        if (contrib[p].valid && (contrib[p].entry == KeyLimbW'(e))) begin
          masked[p]  = contrib[p].value;
          inc_n_d[e] = inc_n_d[e] + 1'b1;
        end
        if (range_res[p].valid && range_res[p].bad && (range_res[p].entry == KeyLimbW'(e))) begin
          range_hit[e] = 1'b1;
        end
        if (key_trl[p] && (side_i[p].limb[KeyLimbW-1:0] == KeyLimbW'(e))) begin
          trl_hit[e] = 1'b1;
          trl_sel[e] = side_i[p].data[2*WordW-1:0];
        end
      end
      for (int unsigned h = 0; h < 2; h++) begin
        inc_d[e][h] = PairW'(masked[2*h]) + PairW'(masked[2*h+1]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q   <= '0;
      inc_n_q <= '0;
    end else begin
      inc_q   <= inc_d;
      inc_n_q <= inc_n_d;
    end
  end

  assign data_o  = key_data;
  assign inc_n_o = inc_n_q;

  // ===========================================================================
  // Window state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_open_q <= '0;
      win_trl_q  <= '0;
      win_bad_q  <= '0;
      win_hold_q <= '0;
      win_cnt_q  <= '0;
      win_acc_q  <= '0;
    end else if (take_i) begin
      win_open_q <= '0;
      win_hold_q <= '0;
    end else begin
      for (int unsigned e = 0; e < KeyLimbWin; e++) begin
        if (open_done_i && (open_slot == KeyLimbW'(e))) begin
          win_open_q[e] <= 1'b1;
          win_trl_q[e]  <= 1'b0;
          win_bad_q[e]  <= 1'b0;
          win_hold_q[e] <= 1'b0;
          win_cnt_q[e]  <= '0;
          win_acc_q[e]  <= '0;
        end else begin
          win_cnt_q[e] <= win_cnt_q[e] + KeyPosW'(inc_n_q[e]);
          win_acc_q[e] <= win_acc_q[e] + KeyAccW'(inc_q[e][0]) + KeyAccW'(inc_q[e][1]);
          if (trl_hit[e]) begin
            win_trl_q[e] <= 1'b1;
          end
          if (range_hit[e]) begin
            win_bad_q[e] <= 1'b1;
          end
          // a failed key limb holds its window until the stream is taken again
          if (red_go_i && (head_i == KeyLimbW'(e))) begin
            win_hold_q[e] <= 1'b1;
          end else if (pass_i && (head_i == KeyLimbW'(e))) begin
            win_hold_q[e] <= 1'b0;
            win_open_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < KeyLimbWin; e++) begin
      if (open_done_i && (open_slot == KeyLimbW'(e))) begin
        win_q[e].limb      <= open_limb_i;
        win_q[e].mod_index <= open_mod_i;
        win_q[e].q         <= open_rsp_i.q;
        win_q[e].mu        <= open_rsp_i.mu;
        win_q[e].k         <= open_rsp_i.k;
      end else if (trl_hit[e]) begin
        win_q[e].trl_checksum  <= trl_sel[e][WordW-1:0];
        win_q[e].trl_mod_index <= trl_sel[e][WordW+:ModIdxW];
        win_q[e].trl_log_n     <= trl_sel[e][WordW+8+:LogNW];
      end
    end
  end

  // ===========================================================================
  // Head and result windows
  // ===========================================================================

  assign head_ready_o = win_open_q[head_i] && win_trl_q[head_i] && !win_hold_q[head_i] &&
                        (win_cnt_q[head_i] == limb_beats_i);
  assign head_q_o     = win_q[head_i].q;
  assign head_mu_o    = win_q[head_i].mu;
  assign head_k_o     = win_q[head_i].k;
  assign head_acc_o   = win_acc_q[head_i];
  assign res_win_o    = win_q[res_entry_i];
  assign res_bad_o    = win_bad_q[res_entry_i];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  for (genvar p = 0; p < AxiPorts; p++) begin : gen_port_asserts
    a_beats_open: assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_data[p] |-> win_open_q[side_i[p].limb[KeyLimbW-1:0]] &&
                      (win_q[side_i[p].limb[KeyLimbW-1:0]].limb == side_i[p].limb));
  end

  a_trl_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_i |-> (trl_hit & win_trl_q) == '0);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
