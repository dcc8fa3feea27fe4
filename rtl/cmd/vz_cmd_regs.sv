// =============================================================================
// vz_cmd_regs.sv : APB register file, queue registers and interrupt
// =============================================================================

module vz_cmd_regs
  import vz_pkg::*;
  import vz_cmd_pkg::*;
#(
  parameter type apb_req_t = vz_pkg::apb_req_t,
  parameter type apb_rsp_t = vz_pkg::apb_rsp_t
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,

  // host side
  // PSTRB and PPROT are ignored, every write is a full word
  /* verilator lint_off UNUSEDSIGNAL */
  input  apb_req_t                                 apb_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output apb_rsp_t                                 apb_rsp_o,
  output logic                                     irq_o,
  output vz_regs_t                                 regs_o,
  output ctr_clear_t                               ctr_clear_o,
  output logic                                     fault_pop_o,
  input  integ_status_t                            integ_status_i,
  output seed_wr_t                                 seed_wr_o,

  // modulus table
  output logic        [ModIdxW-1:0]                mod_sel_o,
  input  mod_entry_t                               mod_rdata_i,
  output mod_wr_t                                  mod_wr_o,

  // queue state
  output queue_regs_t [NumQueues-1:0]              queue_o,
  output logic        [NumQueues-1:0]              clear_stop_o,
  output logic        [NumQueues-1:0]              queue_failed_o,

  // command processor status and pointer updates
  input  logic                                     spad_clear_done_i,
  input  logic        [JobCntW-1:0]                jobs_used_i,
  input  logic        [JobCntW-1:0]                jobs_quar_i,
  input  logic        [NumQueues-1:0][JobCntW-1:0] queue_jobs_i,
  // only the queue of a fetch or a retirement moves the pointers here
  /* verilator lint_off UNUSEDSIGNAL */
  input  fetch_alloc_t                             fetch_alloc_i,
  input  retire_t                                  retire_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  queue_stop_t                              desc_stop_i,
  input  queue_stop_t                              cpl_stop_i
);

  // ===========================================================================
  // Address map
  // ===========================================================================

  // verilog_format: off
  localparam logic [WordW-1:0] IdValue = 32'h565A_0001;

  localparam logic [7:0] AddrId         = 8'h00;
  localparam logic [7:0] AddrCtrl       = 8'h04;
  localparam logic [7:0] AddrStatus     = 8'h08;
  localparam logic [7:0] AddrRetryLimit = 8'h0C;
  localparam logic [7:0] AddrWdog       = 8'h10;
  localparam logic [7:0] AddrDrain      = 8'h14;
  localparam logic [7:0] AddrStarve     = 8'h18;
  localparam logic [7:0] AddrScrubInt   = 8'h1C;
  localparam logic [7:0] AddrIrqStatus  = 8'h20;
  localparam logic [7:0] AddrIrqEnable  = 8'h24;
  localparam logic [7:0] AddrQueueFail  = 8'h28;
  localparam logic [7:0] AddrEccCorr    = 8'h30;
  localparam logic [7:0] AddrEccUncorr  = 8'h34;
  localparam logic [7:0] AddrJobErr     = 8'h38;
  localparam logic [7:0] AddrRetries    = 8'h3C;
  localparam logic [7:0] AddrFaultCount = 8'h40;
  localparam logic [7:0] AddrFaultPop   = 8'h44;
  localparam logic [7:0] AddrFaultRec0  = 8'h48;
  localparam logic [7:0] AddrFaultRec4  = 8'h58;
  localparam logic [7:0] AddrSeedAddr   = 8'h60;
  localparam logic [7:0] AddrSeedData   = 8'h64;

  // queue blocks
  localparam logic [ApbAddrW-1:0] QueueBase   = 16'h0100;
  localparam int unsigned         QueueStride = 'h40;
  localparam logic [ApbAddrW-1:0] QueueEnd    = ApbAddrW'(32'h100 + NumQueues * QueueStride);

  localparam logic [3:0] QDrBaseLo = 4'h0;
  localparam logic [3:0] QDrBaseHi = 4'h1;
  localparam logic [3:0] QDrSize   = 4'h2;
  localparam logic [3:0] QDrHead   = 4'h3;
  localparam logic [3:0] QDrTail   = 4'h4;
  localparam logic [3:0] QCrBaseLo = 4'h5;
  localparam logic [3:0] QCrBaseHi = 4'h6;
  localparam logic [3:0] QCrSize   = 4'h7;
  localparam logic [3:0] QCrHead   = 4'h8;
  localparam logic [3:0] QCrTail   = 4'h9;
  localparam logic [3:0] QCtrl     = 4'hA;
  localparam logic [3:0] QStatus   = 4'hB;

  // modulus table
  localparam logic [5:0] ModPrefix = 6'b000100;

  // interrupt bits
  localparam int unsigned IrqW     = NumQueues + 2;
  localparam int unsigned IrqFault = NumQueues;
  localparam int unsigned IrqQStop = NumQueues + 1;
  // verilog_format: on

  // ===========================================================================
  // Transfer phases
  // ===========================================================================

  logic live_q;
  logic access;
  logic capture;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign access  = apb_req_i.psel & apb_req_i.penable & live_q;
  assign capture = apb_req_i.psel & ~access;

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic [ApbAddrW-1:0] addr;
  logic [9:2]          q_word;
  logic                aligned;
  logic                in_glob;
  logic                in_queue;
  logic                in_mod;
  logic [QueueW-1:0]   q_sel;
  logic [3:0]          q_reg;
  logic [ModIdxW-1:0]  m_sel;
  logic [1:0]          m_field;

  assign addr     = apb_req_i.paddr;
  assign q_word   = addr[9:2] - QueueBase[9:2];
  assign aligned  = (addr[1:0] == 2'b00);
  assign in_glob  = aligned && (addr[ApbAddrW-1:8] == '0);
  assign in_queue = aligned && (addr >= QueueBase) && (addr < QueueEnd);
  assign q_sel    = q_word[9:6];
  assign q_reg    = q_word[5:2];
  assign m_sel    = addr[9:4];
  assign m_field  = addr[3:2];
  assign in_mod   = aligned && (addr[ApbAddrW-1:10] == ModPrefix) &&
                    (32'(m_sel) < NumModuli);

  assign mod_sel_o = m_sel;

  // ===========================================================================
  // Register state
  // ===========================================================================

  logic                   scrub_en_q;
  logic [3:0]             retry_limit_q;
  logic [WordW-1:0]       wdog_default_q;
  logic [WordW-1:0]       drain_timeout_q;
  logic [WordW-1:0]       starve_limit_q;
  logic [23:0]            scrub_interval_q;
  logic [IrqW-1:0]        irq_status_q;
  logic [IrqW-1:0]        irq_enable_q;
  logic [NumQueues-1:0]   queue_failed_q;
  logic [SeedAddrW-1:0]   seed_addr_q;
  seed_wr_t               seed_wr_q;
  logic                   irq_q;
  logic [ApbDataW-1:0]    prdata_q;
  queue_regs_t [NumQueues-1:0] queue_q;
  logic [NumQueues-1:0]   clear_stop_q;

  // ===========================================================================
  // Read data and write checks
  // ===========================================================================

  logic [4:0][WordW-1:0] rec_words;
  logic [2:0]            rec_sel;
  logic [ApbDataW-1:0]   rd_data;
  logic              mapped;
  logic              read_only;
  logic              ring_cfg;
  logic              refused;
  logic              slverr;
  logic [4:0]        q_jobs;

  assign rec_words = integ_status_i.fault_head;
  assign rec_sel   = addr[4:2] - 3'd2;
  assign q_jobs    = queue_jobs_i[q_sel][4:0];

  always_comb begin
    rd_data   = '0;
    mapped    = 1'b0;
    read_only = 1'b0;
    ring_cfg  = 1'b0;
    if (in_glob) begin
      mapped = 1'b1;
      case (addr[7:0])
        AddrId: begin
          rd_data   = IdValue;
          read_only = 1'b1;
        end
        AddrCtrl:       rd_data = ApbDataW'(scrub_en_q);
        AddrStatus: begin
          rd_data[0]    = spad_clear_done_i;
          rd_data[1]    = (jobs_used_i == '0);
          rd_data[13:8]  = jobs_used_i;
          rd_data[21:16] = jobs_quar_i;
          read_only     = 1'b1;
        end
        AddrRetryLimit: rd_data = ApbDataW'(retry_limit_q);
        AddrWdog:       rd_data = wdog_default_q;
        AddrDrain:      rd_data = drain_timeout_q;
        AddrStarve:     rd_data = starve_limit_q;
        AddrScrubInt:   rd_data = ApbDataW'(scrub_interval_q);
        AddrIrqStatus:  rd_data = ApbDataW'(irq_status_q);
        AddrIrqEnable:  rd_data = ApbDataW'(irq_enable_q);
        AddrQueueFail:  rd_data = ApbDataW'(queue_failed_q);
        AddrEccCorr:    rd_data = integ_status_i.ecc_corr;
        AddrEccUncorr:  rd_data = integ_status_i.ecc_uncorr;
        AddrJobErr:     rd_data = integ_status_i.job_err;
        AddrRetries:    rd_data = integ_status_i.retries;
        AddrFaultCount: begin
          rd_data   = {integ_status_i.fault_overflow, 10'b0, integ_status_i.fault_count};
          read_only = 1'b1;
        end
        AddrFaultPop:   rd_data = '0;
        AddrSeedAddr:   rd_data = ApbDataW'(seed_addr_q);
        AddrSeedData:   rd_data = '0;
        default: begin
          mapped = 1'b0;
          if (addr[7:0] >= AddrFaultRec0 && addr[7:0] <= AddrFaultRec4) begin
            mapped    = 1'b1;
            read_only = 1'b1;
            if (integ_status_i.fault_count != '0) begin
              rd_data = rec_words[rec_sel];
            end
          end
        end
      endcase
    end else if (in_queue) begin
      mapped = 1'b1;
      case (q_reg)
        QDrBaseLo: begin
          rd_data  = {queue_q[q_sel].dr_base[31:10], 10'b0};
          ring_cfg = 1'b1;
        end
        QDrBaseHi: begin
          rd_data  = ApbDataW'(queue_q[q_sel].dr_base[AxiAddrW-1:32]);
          ring_cfg = 1'b1;
        end
        QDrSize: begin
          rd_data  = ApbDataW'(queue_q[q_sel].dr_size_log);
          ring_cfg = 1'b1;
        end
        QDrHead: begin
          rd_data   = ApbDataW'(queue_q[q_sel].dr_head);
          read_only = 1'b1;
        end
        QDrTail:   rd_data = ApbDataW'(queue_q[q_sel].dr_tail);
        QCrBaseLo: begin
          rd_data  = {queue_q[q_sel].cr_base[31:6], 6'b0};
          ring_cfg = 1'b1;
        end
        QCrBaseHi: begin
          rd_data  = ApbDataW'(queue_q[q_sel].cr_base[AxiAddrW-1:32]);
          ring_cfg = 1'b1;
        end
        QCrSize: begin
          rd_data  = ApbDataW'(queue_q[q_sel].cr_size_log);
          ring_cfg = 1'b1;
        end
        QCrHead:   rd_data = ApbDataW'(queue_q[q_sel].cr_head);
        QCrTail: begin
          rd_data   = ApbDataW'(queue_q[q_sel].cr_tail);
          read_only = 1'b1;
        end
        QCtrl:     rd_data = ApbDataW'(queue_q[q_sel].enable);
        QStatus: begin
          rd_data[0]     = queue_q[q_sel].stopped;
          rd_data[15:8]  = queue_q[q_sel].stop_cause;
          rd_data[20:16] = q_jobs;
          read_only      = 1'b1;
        end
        default:   mapped = 1'b0;
      endcase
    end else if (in_mod) begin
      mapped = 1'b1;
      unique case (m_field)
        ModFieldQ:    rd_data = mod_rdata_i.q;
        ModFieldMuLo: rd_data = mod_rdata_i.mu[WordW-1:0];
        ModFieldMuHi: rd_data = ApbDataW'(mod_rdata_i.mu[WordW]);
        ModFieldCfg: begin
          rd_data[5:0]   = mod_rdata_i.k;
          rd_data[12:8]  = mod_rdata_i.max_log_n;
          rd_data[16]    = mod_rdata_i.valid;
        end
      endcase
    end
  end

  // ring base and size are fixed while the queue is enabled or holds a job
  assign refused = ring_cfg && (queue_q[q_sel].enable || (queue_jobs_i[q_sel] != '0));
  assign slverr  = !mapped || (apb_req_i.pwrite && (read_only || refused));

  // ===========================================================================
  // Write strobes
  // ===========================================================================

  logic wr_ok;
  logic wr_glob;
  logic wr_queue;

  assign wr_ok    = access && apb_req_i.pwrite && !slverr;
  assign wr_glob  = wr_ok && in_glob;
  assign wr_queue = wr_ok && in_queue;

  logic [ApbDataW-1:0] wdata;
  assign wdata = apb_req_i.pwdata;

  // counter clears and fault pop act in the access cycle, so a read that
  // follows back to back already sees their effect
  always_comb begin
    ctr_clear_o            = '0;
    ctr_clear_o.ecc_corr   = wr_glob && (addr[7:0] == AddrEccCorr);
    ctr_clear_o.ecc_uncorr = wr_glob && (addr[7:0] == AddrEccUncorr);
    ctr_clear_o.job_err    = wr_glob && (addr[7:0] == AddrJobErr);
    ctr_clear_o.retry      = wr_glob && (addr[7:0] == AddrRetries);
  end

  assign fault_pop_o = wr_glob && (addr[7:0] == AddrFaultPop);

  always_comb begin
    mod_wr_o       = '0;
    mod_wr_o.valid = wr_ok && in_mod;
    mod_wr_o.index = m_sel;
    mod_wr_o.field = m_field;
    mod_wr_o.data  = wdata;
  end

  // ===========================================================================
  // Fault record pushes
  // ===========================================================================

  logic fault_pushed;

  assign fault_pushed = integ_status_i.fault_push;

  // ===========================================================================
  // Global registers
  // ===========================================================================

  logic [IrqW-1:0] irq_set;

  always_comb begin
    irq_set                         = '0;
    irq_set[NumQueues-1:0]          = retire_i.valid ? (NumQueues'(1) << retire_i.queue) : '0;
    irq_set[IrqFault]               = fault_pushed;
    irq_set[IrqQStop]               = desc_stop_i.valid || cpl_stop_i.valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_en_q       <= 1'b0;
      retry_limit_q    <= 4'd2;
      wdog_default_q   <= 32'h0010_0000;
      drain_timeout_q  <= 32'h0001_0000;
      starve_limit_q   <= 32'h0010_0000;
      scrub_interval_q <= 24'h00_1000;
      irq_status_q     <= '0;
      irq_enable_q     <= '0;
      queue_failed_q   <= '0;
      seed_addr_q      <= '0;
      seed_wr_q        <= '0;
      irq_q            <= 1'b0;
    end else begin
      seed_wr_q.valid <= 1'b0;
      if (wr_glob) begin
        case (addr[7:0])
          AddrCtrl:       scrub_en_q       <= wdata[0];
          AddrRetryLimit: retry_limit_q    <= wdata[3:0];
          AddrWdog:       wdog_default_q   <= wdata;
          AddrDrain:      drain_timeout_q  <= wdata;
          AddrStarve:     starve_limit_q   <= wdata;
          AddrScrubInt:   scrub_interval_q <= wdata[23:0];
          AddrIrqEnable:  irq_enable_q     <= wdata[IrqW-1:0];
          AddrSeedAddr:   seed_addr_q      <= wdata[SeedAddrW-1:0];
          AddrSeedData: begin
            seed_wr_q.valid <= 1'b1;
            seed_wr_q.addr  <= seed_addr_q;
            seed_wr_q.data  <= wdata;
            seed_addr_q     <= seed_addr_q + 1'b1;
          end
          default: ;
        endcase
      end

      // write one to clear, a hardware set in the same cycle wins
      irq_status_q <= (irq_status_q &
                       ~((wr_glob && addr[7:0] == AddrIrqStatus) ? wdata[IrqW-1:0] : '0)) |
                      irq_set;
      queue_failed_q <= (queue_failed_q &
                         ~((wr_glob && addr[7:0] == AddrQueueFail) ? wdata[NumQueues-1:0] : '0)) |
                        ((retire_i.valid && retire_i.failed) ?
                         (NumQueues'(1) << retire_i.queue) : '0);

      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // ===========================================================================
  // Queue registers
  // ===========================================================================

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic qwr;
    logic qdesc_stop;
    logic qcpl_stop;

    assign qwr        = wr_queue && (q_sel == QueueW'(q));
    assign qdesc_stop = desc_stop_i.valid && (desc_stop_i.queue == QueueW'(q));
    assign qcpl_stop  = cpl_stop_i.valid && (cpl_stop_i.queue == QueueW'(q));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        queue_q[q]      <= '0;
        clear_stop_q[q] <= 1'b0;
      end else begin
        clear_stop_q[q] <= qwr && (q_reg == QCtrl) && wdata[1];

        // software writes
        if (qwr) begin
          case (q_reg)
            QDrBaseLo: queue_q[q].dr_base[31:10] <= wdata[31:10];
            QDrBaseHi: queue_q[q].dr_base[AxiAddrW-1:32] <= wdata[15:0];
            QDrSize: begin
              queue_q[q].dr_size_log <= wdata[SizeLogW-1:0];
              queue_q[q].dr_head     <= '0;
              queue_q[q].dr_tail     <= '0;
              queue_q[q].fetch_ptr   <= '0;
            end
            QDrTail:   queue_q[q].dr_tail <= wdata[RingPtrW-1:0];
            QCrBaseLo: queue_q[q].cr_base[31:6] <= wdata[31:6];
            QCrBaseHi: queue_q[q].cr_base[AxiAddrW-1:32] <= wdata[15:0];
            QCrSize: begin
              queue_q[q].cr_size_log <= wdata[SizeLogW-1:0];
              queue_q[q].cr_head     <= '0;
              queue_q[q].cr_tail     <= '0;
            end
            QCrHead:   queue_q[q].cr_head <= wdata[RingPtrW-1:0];
            QCtrl: begin
              queue_q[q].enable <= wdata[0];
              if (wdata[1]) begin
                queue_q[q].stopped    <= 1'b0;
                queue_q[q].stop_cause <= '0;
              end
            end
            default: ;
          endcase
        end

        // hardware pointer updates
        if (fetch_alloc_i.valid && (fetch_alloc_i.queue == QueueW'(q))) begin
          queue_q[q].fetch_ptr <= queue_q[q].fetch_ptr + 1'b1;
        end
        if (retire_i.valid && (retire_i.queue == QueueW'(q))) begin
          queue_q[q].dr_head <= queue_q[q].dr_head + 1'b1;
          queue_q[q].cr_tail <= queue_q[q].cr_tail + 1'b1;
        end

        // the first stop keeps its cause until CLEAR_STOP
        if ((qdesc_stop || qcpl_stop) && !queue_q[q].stopped) begin
          queue_q[q].stopped    <= 1'b1;
          queue_q[q].stop_cause <= qcpl_stop ? cpl_stop_i.cause : desc_stop_i.cause;
        end
      end
    end
  end

  assign queue_o        = queue_q;
  assign clear_stop_o   = clear_stop_q;
  assign queue_failed_o = queue_failed_q;

  // ===========================================================================
  // Read data capture
  // ===========================================================================

  // read data is sampled in every cycle of a transfer before it completes, so
  // a transfer that waited out the reset returns the state after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q <= '0;
    end else if (capture) begin
      prdata_q <= apb_req_i.pwrite ? '0 : rd_data;
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = live_q;
    apb_rsp_o.prdata  = prdata_q;
    apb_rsp_o.pslverr = access && slverr;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    regs_o                = '0;
    regs_o.retry_limit    = retry_limit_q;
    regs_o.wdog_default   = wdog_default_q;
    regs_o.drain_timeout  = drain_timeout_q;
    regs_o.starve_limit   = starve_limit_q;
    regs_o.scrub_en       = scrub_en_q;
    regs_o.scrub_interval = scrub_interval_q;
  end

  assign irq_o     = irq_q;
  assign seed_wr_o = seed_wr_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // zero wait states once out of reset
  a_pready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_q |-> apb_rsp_o.pready);

  // one retirement per queue register update
  a_retire_q: assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_i.valid |-> !queue_q[retire_i.queue].stopped ||
                       (queue_q[retire_i.queue].stop_cause != CauseCplWrite));

  // the ring size never changes under a running queue
  a_fetch_size: assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_alloc_i.valid |-> queue_q[fetch_alloc_i.queue].enable);

  a_no_x: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({apb_rsp_o.pready, apb_rsp_o.pslverr, irq_o}));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
