// =============================================================================
// vz_load_read.sv : burst pipeline, AXI read managers and beat sums
// =============================================================================

module vz_load_read
  import vz_pkg::*;
  import vz_load_pkg::*;
(
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  input  logic                                                run_i,
  input  logic          [NumJobs-1:0]                         abort_i,

  // bursts of the streams
  input  logic          [NumStreams-1:0]                      breq_valid_i,
  input  load_breq_t    [NumStreams-1:0]                      breq_i,
  input  logic          [NumStreams-1:0][AxiPorts-1:0]        breq_ports_i,
  output logic          [NumStreams-1:0]                      bsel_o,
  output logic          [$clog2(AxiPorts)-1:0]                bsel_port_o,
  input  logic          [NumStreams-1:0]                      bdrop_i,
  output logic          [NumStreams-1:0]                      bpending_o,
  output logic          [NumStreams-1:0]                      balloc_o,

  // tracker releases
  output logic          [NumErrCtx-1:0][3:0]                  trk_dec_o,
  output logic          [AxiPorts-1:0][1:0]                   key_free_o,
  output logic          [AxiPorts-1:0]                        key_share_o,

  // beats, checks and sums
  output load_err_t                                           gen_err_o,
  output load_err_t     [AxiPorts-1:0]                        port_err_o,
  output load_side_t    [AxiPorts-1:0]                        side_o,
  output load_sum_in_t  [AxiPorts-1:0]                        sum_o,
  output load_trl_t     [AxiPorts-1:0]                        trl_o,
  input  logic          [AxiPorts-1:0][WordW-1:0]             q_word_i,
  output load_range_t   [AxiPorts-1:0]                        range_o,
  output load_contrib_t [AxiPorts-1:0]                        contrib_o,

  // skid buffers towards the scratchpad
  output logic          [AxiPorts-1:0][SkidDepth-1:0]                skid_valid_o,
  output load_beat_t    [AxiPorts-1:0][SkidDepth-1:0]                skid_beat_o,
  output logic          [AxiPorts-1:0][SkidDepth-1:0][SkidDepth-1:0] skid_older_o,
  input  logic          [AxiPorts-1:0][SkidDepth-1:0]                skid_take_i,

  // AXI read channels
  output axi_ax_t       [AxiPorts-1:0]                        ar_o,
  output logic          [AxiPorts-1:0]                        ar_valid_o,
  input  logic          [AxiPorts-1:0]                        ar_ready_i,
  input  axi_r_t        [AxiPorts-1:0]                        r_i,
  input  logic          [AxiPorts-1:0]                        r_valid_i,
  output logic          [AxiPorts-1:0]                        r_ready_o
);

  // ===========================================================================
  // Address pipeline and read managers
  // ===========================================================================

  logic       [AxiPorts-1:0]               port_ready;
  logic       [AxiPorts-1:0][TrkFreeW-1:0] port_trk_free;
  logic       [AxiPorts-1:0][ArqCntW-1:0]  port_arq_free;
  logic       [AxiPorts-1:0]               port_valid;
  load_trk_t                               port_trk;
  logic       [BeatAddrW-1:0]              port_addr;
  logic                                    port_single;
  logic       [NumStreams-1:0]             blost;
  logic       [$clog2(AxiPorts)-1:0]       blost_port;
  logic       [AxiPorts-1:0]               skip_free;
  logic       [AxiPorts-1:0][StreamW-1:0]  skip_stream;
  logic       [AxiPorts-1:0]               last_free;
  logic       [AxiPorts-1:0][StreamW-1:0]  last_stream;
  logic       [NumErrCtx-1:0][3:0]         trk_dec;
  logic       [AxiPorts-1:0][1:0]          key_free;

  vz_load_burst u_burst (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (breq_valid_i),
    .req_i         (breq_i),
    .req_ports_i   (breq_ports_i),
    .sel_o         (bsel_o),
    .sel_port_o    (bsel_port_o),
    .drop_i        (bdrop_i),
    .pending_o     (bpending_o),
    .alloc_o       (balloc_o),
    .lost_o        (blost),
    .lost_port_o   (blost_port),
    .port_ready_i  (port_ready),
    .port_trk_free_i (port_trk_free),
    .port_arq_free_i (port_arq_free),
    .port_valid_o  (port_valid),
    .port_trk_o    (port_trk),
    .port_addr_o   (port_addr),
    .port_single_o (port_single),
    .err_o         (gen_err_o)
  );

  for (genvar p = 0; p < AxiPorts; p++) begin : gen_port
    vz_load_port u_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_i          (run_i),
      .burst_valid_i  (port_valid[p]),
      .burst_ready_o  (port_ready[p]),
      .burst_trk_i    (port_trk),
      .burst_addr_i   (port_addr),
      .burst_single_i (port_single),
      .trk_free_o     (port_trk_free[p]),
      .arq_free_o     (port_arq_free[p]),
      .abort_i        (abort_i),
      .ar_o           (ar_o[p]),
      .ar_valid_o     (ar_valid_o[p]),
      .ar_ready_i     (ar_ready_i[p]),
      .r_i            (r_i[p]),
      .r_valid_i      (r_valid_i[p]),
      .r_ready_o      (r_ready_o[p]),
      .skip_free_o    (skip_free[p]),
      .skip_stream_o  (skip_stream[p]),
      .last_free_o    (last_free[p]),
      .last_stream_o  (last_stream[p]),
      .sum_o          (sum_o[p]),
      .trl_o          (trl_o[p]),
      .err_o          (port_err_o[p]),
      .side_o         (side_o[p]),
      .skid_valid_o   (skid_valid_o[p]),
      .skid_beat_o    (skid_beat_o[p]),
      .skid_older_o   (skid_older_o[p]),
      .skid_take_i    (skid_take_i[p])
    );

    vz_load_sum u_sum (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_i      (sum_o[p]),
      .q_i       (q_word_i[p]),
      .range_o   (range_o[p]),
      .contrib_o (contrib_o[p])
    );
  end

  // ===========================================================================
  // Tracker releases
  // ===========================================================================

  // tracker releases per context
  always_comb begin
    trk_dec = '0;
    for (int unsigned c = 0; c < NumErrCtx; c++) begin
      for (int unsigned p = 0; p < AxiPorts; p++) begin
        if (skip_free[p] && (skip_stream[p] == StreamW'(c))) begin
          trk_dec[c] = trk_dec[c] + 1'b1;
        end
        if (last_free[p] && (last_stream[p] == StreamW'(c))) begin
          trk_dec[c] = trk_dec[c] + 1'b1;
        end
      end
    end
  end

  // key bursts leaving each port: tracker freed, or never placed
  always_comb begin
    for (int unsigned p = 0; p < AxiPorts; p++) begin
      key_free[p] = 2'(skip_free[p] && (skip_stream[p] == StreamW'(KeyStream))) +
                    2'(last_free[p] && (last_stream[p] == StreamW'(KeyStream))) +
                    2'(blost[KeyStream] && (blost_port == $clog2(AxiPorts)'(p)));
    end
  end

  assign trk_dec_o  = trk_dec;
  assign key_free_o = key_free;

  // ===========================================================================
  // Ports shared with the key stream
  // ===========================================================================

  // A port is shared while a burst of another stream is on it, from selection
  // to the release of its tracker, or while another stream offers a burst
  // that the port may take.
  localparam logic [NumStreams-1:0] KeyMask = NumStreams'(1) << KeyStream;

  logic [AxiPorts-1:0][TrkFreeW-1:0] other_cnt_q;
  logic [AxiPorts-1:0][TrkFreeW-1:0] other_cnt_d;
  logic [AxiPorts-1:0]               other_sel;
  logic [AxiPorts-1:0][1:0]          other_free;
  logic [AxiPorts-1:0]               other_wait;
  logic [AxiPorts-1:0]               share_q;

  always_comb begin
    for (int unsigned p = 0; p < AxiPorts; p++) begin
      other_sel[p]  = ((bsel_o & ~KeyMask) != '0) && (bsel_port_o == $clog2(AxiPorts)'(p));
      other_free[p] = 2'(skip_free[p] && (skip_stream[p] != StreamW'(KeyStream))) +
                      2'(last_free[p] && (last_stream[p] != StreamW'(KeyStream))) +
                      2'(((blost & ~KeyMask) != '0) && (blost_port == $clog2(AxiPorts)'(p)));
      other_cnt_d[p] = other_cnt_q[p] + TrkFreeW'(other_sel[p]) - TrkFreeW'(other_free[p]);
      other_wait[p]  = 1'b0;
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if ((s != KeyStream) && breq_valid_i[s] && breq_ports_i[s][p]) begin
          other_wait[p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_cnt_q <= '0;
      share_q     <= '0;
    end else begin
      for (int unsigned p = 0; p < AxiPorts; p++) begin
        other_cnt_q[p] <= other_cnt_d[p];
        share_q[p]     <= (other_cnt_d[p] != '0) || other_wait[p];
      end
    end
  end

  assign key_share_o = share_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_ready_low_in_reset: assert property (@(posedge clk_i)
    !rst_ni |-> (r_ready_o == '0) && (ar_valid_o == '0));

  for (genvar p = 0; p < AxiPorts; p++) begin : gen_share_asserts
    a_other_no_underflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
      {1'b0, other_cnt_q[p]} + (TrkFreeW + 1)'(other_sel[p]) >= (TrkFreeW + 1)'(other_free[p]));

    // every other burst on the port holds a tracker or a pipeline stage
    a_other_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(other_cnt_q[p]) <= NumTrk - 32'(port_trk_free[p]) + 3);

    a_share_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (other_cnt_q[p] != '0) |-> key_share_o[p]);
  end

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
