// =============================================================================
// vz_spad.sv : banked SECDED scratchpad with arbiters, clear and scrub
// =============================================================================

module vz_spad
  import vz_pkg::*;
#(
  parameter vz_cfg_t     Cfg           = VzDefaultCfg,
  parameter int unsigned NumRdCompute  = 1,
  parameter int unsigned NumWrCompute  = 1,
  // longest wait of a presented transfer beat, seven lost cycles and a rest
  parameter int unsigned XferWaitBound = SpadYieldAfter + 1
) (
  input logic     clk_i,
  input logic     rst_ni,
  // only the scrub fields of the register block are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input vz_regs_t regs_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // compute clients, whole requests
  input  spad_rd_req_t [NumRdCompute-1:0] rd_req_i,
  output logic         [NumRdCompute-1:0] rd_gnt_o,
  output spad_rd_rsp_t [NumRdCompute-1:0] rd_rsp_o,

  input  spad_wr_req_t [NumWrCompute-1:0] wr_req_i,
  output logic         [NumWrCompute-1:0] wr_gnt_o,

  // transfer clients, one grant per 16-bank group
  input  spad_rd_req_t                    xfer_rd_req_i,
  output logic         [  SpadGroups-1:0] xfer_rd_gnt_o,
  output logic                            xfer_rd_block_o,
  output spad_rd_rsp_t                    xfer_rd_rsp_o,

  input  spad_wr_req_t                    xfer_wr_req_i,
  output logic         [  SpadGroups-1:0] xfer_wr_gnt_o,

  output logic             clear_done_o,
  output logic       [7:0] ecc_corr_o,
  output err_event_t       err_event_o
);

  localparam int unsigned AddrW = $clog2(Cfg.SpadRows);
  localparam int unsigned NumRdSrc = NumRdCompute + 1;
  localparam int unsigned NumWrSrc = NumWrCompute + 1;
  localparam int unsigned XferRd = NumRdCompute;
  localparam int unsigned XferWr = NumWrCompute;
  localparam int unsigned ScrubWr = NumWrCompute;
  localparam int unsigned CountW = 8;
  localparam int unsigned TreeNodes = 2 * NumBanks - 1;
  localparam int unsigned ShareW = SpadShareW;

  // The bank slice registers the grant, reads the RAM and registers the
  // decoded word, which fixes the read latency at three cycles.
  if (SpadRdLatency != 3) begin : g_latency_check
    $error("vz_spad: bank slice pipeline gives a read latency of 3");
  end

  if ((1 << AddrW) != Cfg.SpadRows || AddrW > SpadRowW) begin : g_rows_check
    $error("vz_spad: SpadRows must be a power of two of at most 2^SpadRowW");
  end

  // ===========================================================================
  // Clear sweep
  // ===========================================================================

  logic             clear_done_q;
  logic [AddrW-1:0] clear_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_done_q <= 1'b0;
      clear_row_q  <= '0;
    end else if (!clear_done_q) begin
      clear_row_q <= clear_row_q + AddrW'(1);
      if (clear_row_q == '1) begin
        clear_done_q <= 1'b1;
      end
    end
  end

  assign clear_done_o = clear_done_q;

  // ===========================================================================
  // Read arbitration
  // ===========================================================================

  logic [NumRdCompute-1:0]               rd_valid;
  logic [NumRdCompute-1:0][NumBanks-1:0] rd_en;
  logic [NumRdCompute-1:0]               rd_gnt;
  logic [  SpadGroups-1:0]               xfer_rd_gnt;
  logic                                  scrub_rd_go;
  logic                                  rd_yield_done;
  logic [      ShareW-1:0]               rd_yield_beats;
  logic                                  scrub_rd_force;
  logic [       AddrW-1:0]               scrub_row;

  always_comb begin
    for (int c = 0; c < NumRdCompute; c++) begin
      rd_valid[c] = rd_req_i[c].valid && clear_done_q;
      rd_en[c]    = rd_req_i[c].en;
    end
  end

  // a forced scrub slot takes every bank for one cycle
  vz_spad_side #(
    .NumClients(NumRdCompute)
  ) u_rd_side (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .block_i      (scrub_rd_force || !clear_done_q),
    .valid_i      (rd_valid),
    .en_i         (rd_en),
    .gnt_o        (rd_gnt),
    .xfer_valid_i (xfer_rd_req_i.valid),
    .xfer_en_i    (xfer_rd_req_i.en),
    .xfer_gnt_o   (xfer_rd_gnt),
    .yield_done_o (rd_yield_done),
    .yield_beats_o(rd_yield_beats)
  );

  assign rd_gnt_o        = rd_gnt;
  assign xfer_rd_gnt_o   = xfer_rd_gnt;
  assign xfer_rd_block_o = scrub_rd_force || !clear_done_q;

  // ===========================================================================
  // Write arbitration
  // ===========================================================================

  logic [NumWrSrc-1:0]               wr_valid;
  logic [NumWrSrc-1:0][NumBanks-1:0] wr_en;
  logic [NumWrSrc-1:0]               wr_gnt;
  logic [SpadGroups-1:0]             xfer_wr_gnt;
  logic                              scrub_wr_req;
  logic [NumBanks-1:0]               scrub_wr_en;
  logic [NumBanks-1:0][   WordW-1:0] scrub_wr_data;
  logic                              wr_yield_done;
  logic [ShareW-1:0]                 wr_yield_beats;

  // the scrub write-back competes as the last compute client
  always_comb begin
    for (int c = 0; c < NumWrCompute; c++) begin
      wr_valid[c] = wr_req_i[c].valid && clear_done_q;
      wr_en[c]    = wr_req_i[c].en;
    end
    wr_valid[ScrubWr] = scrub_wr_req;
    wr_en[ScrubWr]    = scrub_wr_en;
  end

  vz_spad_side #(
    .NumClients(NumWrSrc)
  ) u_wr_side (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .block_i      (!clear_done_q),
    .valid_i      (wr_valid),
    .en_i         (wr_en),
    .gnt_o        (wr_gnt),
    .xfer_valid_i (xfer_wr_req_i.valid),
    .xfer_en_i    (xfer_wr_req_i.en),
    .xfer_gnt_o   (xfer_wr_gnt),
    .yield_done_o (wr_yield_done),
    .yield_beats_o(wr_yield_beats)
  );

  assign wr_gnt_o      = wr_gnt[NumWrCompute-1:0];
  assign xfer_wr_gnt_o = xfer_wr_gnt;

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [NumBanks-1:0][   WordW-1:0] bank_data;
  logic [NumBanks-1:0][NumRdSrc-1:0] bank_poison;
  logic [NumBanks-1:0]               bank_single;
  logic [NumBanks-1:0]               bank_double;
  logic [NumBanks-1:0]               bank_wr_hit;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [NumRdSrc-1:0]            rd_gnt_bank;
    logic [NumRdSrc-1:0]            rd_en_bank;
    logic [NumRdSrc-1:0][AddrW-1:0] rd_row_bank;
    logic [NumWrSrc-1:0]            wr_gnt_bank;
    logic [NumWrSrc-1:0]            wr_en_bank;
    logic [NumWrSrc-1:0][AddrW-1:0] wr_row_bank;
    logic [NumWrSrc-1:0][WordW-1:0] wr_data_bank;
    logic                           ram_wr_en;
    logic [   AddrW-1:0]            ram_wr_addr;
    logic [   CodeW-1:0]            ram_wr_data;
    logic                           ram_rd_en;
    logic [   AddrW-1:0]            ram_rd_addr;
    logic [   CodeW-1:0]            ram_rd_data;

    // the transfer client is the last source, granted by the bank's group
    always_comb begin
      for (int c = 0; c < NumRdCompute; c++) begin
        rd_gnt_bank[c] = rd_gnt[c];
        rd_en_bank[c]  = rd_req_i[c].en[b];
        rd_row_bank[c] = rd_req_i[c].row[b][AddrW-1:0];
      end
      rd_gnt_bank[XferRd] = xfer_rd_gnt[b/BeatWords];
      rd_en_bank[XferRd]  = xfer_rd_req_i.en[b];
      rd_row_bank[XferRd] = xfer_rd_req_i.row[b][AddrW-1:0];
      for (int c = 0; c < NumWrCompute; c++) begin
        wr_gnt_bank[c]  = wr_gnt[c];
        wr_en_bank[c]   = wr_req_i[c].en[b];
        wr_row_bank[c]  = wr_req_i[c].row[b][AddrW-1:0];
        wr_data_bank[c] = wr_req_i[c].data[b];
      end
      wr_gnt_bank[XferWr]  = xfer_wr_gnt[b/BeatWords];
      wr_en_bank[XferWr]   = xfer_wr_req_i.en[b];
      wr_row_bank[XferWr]  = xfer_wr_req_i.row[b][AddrW-1:0];
      wr_data_bank[XferWr] = xfer_wr_req_i.data[b];
    end

    vz_spad_bank #(
      .NumRdClients(NumRdSrc),
      .NumWrClients(NumWrSrc),
      .AddrW       (AddrW)
    ) u_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_gnt_i     (rd_gnt_bank),
      .rd_en_i      (rd_en_bank),
      .rd_row_i     (rd_row_bank),
      .scrub_rd_i   (scrub_rd_go),
      .scrub_row_i  (scrub_row),
      .wr_gnt_i     (wr_gnt_bank),
      .wr_en_i      (wr_en_bank),
      .wr_row_i     (wr_row_bank),
      .wr_data_i    (wr_data_bank),
      .scrub_wr_i   (wr_gnt[ScrubWr] && scrub_wr_en[b]),
      .scrub_data_i (scrub_wr_data[b]),
      .clear_i      (!clear_done_q),
      .clear_row_i  (clear_row_q),
      .ram_wr_en_o  (ram_wr_en),
      .ram_wr_addr_o(ram_wr_addr),
      .ram_wr_data_o(ram_wr_data),
      .ram_rd_en_o  (ram_rd_en),
      .ram_rd_addr_o(ram_rd_addr),
      .ram_rd_data_i(ram_rd_data),
      .rd_data_o    (bank_data[b]),
      .rd_poison_o  (bank_poison[b]),
      .rd_single_o  (bank_single[b]),
      .rd_double_o  (bank_double[b]),
      .wr_hit_o     (bank_wr_hit[b])
    );

    vz_ram_1r1w #(
      .Depth(Cfg.SpadRows),
      .Width(CodeW)
    ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data)
    );
  end

  // ===========================================================================
  // Read responses
  // ===========================================================================

  logic [SpadRdLatency-1:0][NumRdSrc-1:0] rd_gnt_pipe_q;
  logic [SpadRdLatency-1:0]               scrub_rd_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_gnt_pipe_q   <= '0;
      scrub_rd_pipe_q <= '0;
    end else begin
      rd_gnt_pipe_q[0]   <= {xfer_rd_gnt != '0, rd_gnt};
      scrub_rd_pipe_q[0] <= scrub_rd_go;
      for (int s = 1; s < SpadRdLatency; s++) begin
        rd_gnt_pipe_q[s]   <= rd_gnt_pipe_q[s-1];
        scrub_rd_pipe_q[s] <= scrub_rd_pipe_q[s-1];
      end
    end
  end

  // data is shared by all clients, poison is masked per owner
  always_comb begin
    for (int c = 0; c < NumRdCompute; c++) begin
      rd_rsp_o[c].valid = rd_gnt_pipe_q[SpadRdLatency-1][c];
      rd_rsp_o[c].data  = bank_data;
      for (int b = 0; b < NumBanks; b++) begin
        rd_rsp_o[c].poison[b] = bank_poison[b][c];
      end
    end
    xfer_rd_rsp_o.valid = rd_gnt_pipe_q[SpadRdLatency-1][XferRd];
    xfer_rd_rsp_o.data  = bank_data;
    for (int b = 0; b < NumBanks; b++) begin
      xfer_rd_rsp_o.poison[b] = bank_poison[b][XferRd];
    end
  end

  // ===========================================================================
  // Scrubber
  // ===========================================================================

  vz_spad_scrub #(
    .AddrW(AddrW)
  ) u_scrub (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enable_i    (regs_i.scrub_en),
    .interval_i  (regs_i.scrub_interval),
    .clear_done_i(clear_done_q),
    .client_rd_i ((rd_valid != '0) || xfer_rd_req_i.valid),
    .rd_go_o     (scrub_rd_go),
    .rd_force_o  (scrub_rd_force),
    .row_o       (scrub_row),
    .rsp_valid_i (scrub_rd_pipe_q[SpadRdLatency-1]),
    .rsp_single_i(bank_single),
    .rsp_double_i(bank_double),
    .rsp_data_i  (bank_data),
    .wr_hit_i    (bank_wr_hit),
    .wr_req_o    (scrub_wr_req),
    .wr_en_o     (scrub_wr_en),
    .wr_data_o   (scrub_wr_data),
    .wr_gnt_i    (wr_gnt[ScrubWr]),
    .err_event_o (err_event_o)
  );

  // ===========================================================================
  // Corrected word count
  // ===========================================================================

  // Heap-ordered adder tree, seven levels deep. Every bank returns at most one
  // word per cycle, so the count never exceeds 128 and cannot saturate.
  logic [TreeNodes-1:0][CountW-1:0] count_tree;
  logic [   CountW-1:0]             ecc_corr_q;

  always_comb begin
    for (int n = 0; n < NumBanks; n++) begin
      count_tree[NumBanks-1+n] = CountW'(bank_single[n]);
    end
    for (int n = NumBanks - 2; n >= 0; n--) begin
      count_tree[n] = count_tree[2*n+1] + count_tree[2*n+2];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corr_q <= '0;
    end else begin
      ecc_corr_q <= count_tree[0];
    end
  end

  assign ecc_corr_o = ecc_corr_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_clear_done_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_done_o |=> clear_done_o);
  a_scrub_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_rd_go |-> (rd_gnt == '0) && (xfer_rd_gnt == '0));
  a_scrub_wr_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_wr_req |-> clear_done_q);
  a_xfer_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (xfer_rd_gnt != '0) || (xfer_wr_gnt != '0) |-> clear_done_q);

  for (genvar c = 0; c < NumRdCompute; c++) begin : g_assert_rd
    logic [NumBanks-1:0] row_bad;

    always_comb begin
      for (int b = 0; b < NumBanks; b++) begin
        row_bad[b] = rd_req_i[c].en[b] && (32'(rd_req_i[c].row[b]) >= Cfg.SpadRows);
      end
    end

    a_gnt_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_gnt_o[c] |-> rd_req_i[c].valid && clear_done_o);
    a_gnt_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_gnt_o[c] |-> (row_bad == '0));
    a_rsp_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_gnt_o[c] |-> ##SpadRdLatency rd_rsp_o[c].valid);
    a_rsp_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_o[c].valid |-> $past(
        rd_gnt_o[c], SpadRdLatency
    ));
  end

  for (genvar c = 0; c < NumWrCompute; c++) begin : g_assert_wr
    logic [NumBanks-1:0] row_bad;

    always_comb begin
      for (int b = 0; b < NumBanks; b++) begin
        row_bad[b] = wr_req_i[c].en[b] && (32'(wr_req_i[c].row[b]) >= Cfg.SpadRows);
      end
    end

    a_gnt_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_gnt_o[c] |-> wr_req_i[c].valid && clear_done_o);
    a_gnt_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_gnt_o[c] |-> (row_bad == '0));
  end

  // transfer beats: rows in range, read data three cycles after the grant
  logic [NumBanks-1:0] xfer_row_bad;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      xfer_row_bad[b] = (xfer_rd_gnt[b/BeatWords] && xfer_rd_req_i.en[b] &&
                         (32'(xfer_rd_req_i.row[b]) >= Cfg.SpadRows)) ||
                        (xfer_wr_gnt[b/BeatWords] && xfer_wr_req_i.en[b] &&
                         (32'(xfer_wr_req_i.row[b]) >= Cfg.SpadRows));
    end
  end

  a_xfer_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xfer_row_bad == '0);

  // Presented beats count their unblocked cycles without a grant. Every
  // request on an aged group is held back while the side is yielded, so the
  // count never restarts before the grant.
  int unsigned xfer_rd_wait_q[SpadGroups];
  int unsigned xfer_wr_wait_q[SpadGroups];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_rd_wait_q <= '{default: 0};
      xfer_wr_wait_q <= '{default: 0};
    end else begin
      for (int g = 0; g < SpadGroups; g++) begin
        if (!xfer_rd_req_i.valid || !xfer_rd_req_i.en[g*BeatWords] || xfer_rd_gnt[g]) begin
          xfer_rd_wait_q[g] <= 0;
        end else if (clear_done_q && !scrub_rd_force) begin
          xfer_rd_wait_q[g] <= xfer_rd_wait_q[g] + 1;
        end
        if (!xfer_wr_req_i.valid || !xfer_wr_req_i.en[g*BeatWords] || xfer_wr_gnt[g]) begin
          xfer_wr_wait_q[g] <= 0;
        end else if (clear_done_q) begin
          xfer_wr_wait_q[g] <= xfer_wr_wait_q[g] + 1;
        end
      end
    end
  end

  for (genvar g = 0; g < SpadGroups; g++) begin : g_assert_xfer_wait
    a_xfer_rd_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) xfer_rd_wait_q[g] <= XferWaitBound);
    a_xfer_wr_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) xfer_wr_wait_q[g] <= XferWaitBound);
  end
  // beats per closed yield, the full share and a short one on each side
  c_rd_yield_share :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rd_yield_done && (rd_yield_beats >= ShareW'(SpadYieldBeats)));
  c_rd_yield_short :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rd_yield_done && (rd_yield_beats < ShareW'(SpadYieldBeats)));
  c_wr_yield_share :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    wr_yield_done && (wr_yield_beats >= ShareW'(SpadYieldBeats)));
  c_wr_yield_short :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    wr_yield_done && (wr_yield_beats < ShareW'(SpadYieldBeats)));

  a_xfer_rsp_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (xfer_rd_gnt != '0) |-> ##SpadRdLatency xfer_rd_rsp_o.valid);
  a_xfer_rsp_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xfer_rd_rsp_o.valid |-> $past(xfer_rd_gnt != '0, SpadRdLatency));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
