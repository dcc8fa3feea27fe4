// =============================================================================
// vz_load_burst.sv : burst selection, address checks and port choice
// =============================================================================

module vz_load_burst
  import vz_pkg::*;
  import vz_load_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // streams
  input  logic       [NumStreams-1:0]       req_valid_i,
  input  load_breq_t [NumStreams-1:0]       req_i,
  input  logic       [NumStreams-1:0][AxiPorts-1:0] req_ports_i,
  output logic       [NumStreams-1:0]       sel_o,
  output logic       [$clog2(AxiPorts)-1:0] sel_port_o,
  input  logic       [NumStreams-1:0]       drop_i,
  output logic       [NumStreams-1:0]       pending_o,
  output logic       [NumStreams-1:0]       alloc_o,
  output logic       [NumStreams-1:0]       lost_o,
  output logic       [$clog2(AxiPorts)-1:0] lost_port_o,

  // ports
  input  logic       [AxiPorts-1:0]         port_ready_i,
  input  logic       [AxiPorts-1:0][TrkFreeW-1:0] port_trk_free_i,
  input  logic       [AxiPorts-1:0][ArqCntW-1:0]  port_arq_free_i,
  output logic       [AxiPorts-1:0]         port_valid_o,
  output load_trk_t                         port_trk_o,
  output logic       [BeatAddrW-1:0]        port_addr_o,
  output logic                              port_single_o,

  // check failures
  output load_err_t                         err_o
);

  // verilog_format: off
  localparam int unsigned PortW     = $clog2(AxiPorts);
  localparam int unsigned OffBytesW = CursorW + 11;
  // verilog_format: on

  typedef struct packed {
    logic               valid;
    logic [StreamW-1:0] stream;
    logic [PortW-1:0]   port;
    load_breq_t         req;
  } stage1_t;

  typedef struct packed {
    logic                  valid;
    logic [StreamW-1:0]    stream;
    logic [PortW-1:0]      port;
    kind_e                 kind;
    logic [LimbW-1:0]      limb;
    logic [BurstIdxW-1:0]  burst;
    logic [JobW-1:0]       job;
    logic [AttemptW-1:0]   attempt;
    logic [PageW-1:0]      page;
    logic [FetchSlotW-1:0] slot;
    logic [MemAguW-1:0]    mem_addr;
    logic [MemAguW-1:0]    mem_end;
    logic [RegAguW-1:0]    reg_addr;
    logic [RegAguW-1:0]    reg_end;
    logic [RegWordsW-1:0]  region_words;
    logic [MemAguW-1:0]    extent_lo;
    logic [MemAguW-1:0]    extent_hi;
  } stage2_t;

  typedef struct packed {
    logic                  valid;
    logic [StreamW-1:0]    stream;
    logic [PortW-1:0]      port;
    kind_e                 kind;
    logic [LimbW-1:0]      limb;
    logic [BurstIdxW-1:0]  burst;
    logic [JobW-1:0]       job;
    logic [AttemptW-1:0]   attempt;
    logic [PageW-1:0]      page;
    logic [FetchSlotW-1:0] slot;
    logic [MemAguW-1:0]    mem_addr;
    logic [RegAguW-1:0]    reg_addr;
    logic                  extent_ok;
    logic                  region_ok;
  } stage3_t;

  stage1_t            s1_q;
  stage2_t            s2_q;
  stage3_t            s3_q;
  stage1_t            s1_d;
  stage2_t            s2_d;
  stage3_t            s3_d;
  logic [StreamW-1:0] rr_stream_q;
  logic [PortW-1:0]   rr_data_q;
  logic [PortW-1:0]   rr_misc_q;

  // ===========================================================================
  // Port room
  // ===========================================================================

  // A burst is selected only together with a port that will take it three
  // cycles later, counting the bursts already in the pipeline for that port.
  // The pipeline therefore never stalls, and a stream with no room on its
  // ports is passed over in the same cycle. The LOAD and key streams leave
  // the reserved trackers of every port to the descriptor and constant
  // contexts.
  logic [AxiPorts-1:0][1:0] in_pipe;
  logic [AxiPorts-1:0]      room_any;
  logic [AxiPorts-1:0]      room_data;

  always_comb begin
    for (int unsigned p = 0; p < AxiPorts; p++) begin
      in_pipe[p] = 2'(s1_q.valid && (s1_q.port == PortW'(p))) +
                   2'(s2_q.valid && (s2_q.port == PortW'(p))) +
                   2'(s3_q.valid && (s3_q.port == PortW'(p)));
      room_any[p]  = (port_trk_free_i[p] > TrkFreeW'(in_pipe[p])) &&
                     (port_arq_free_i[p] > ArqCntW'(in_pipe[p]));
      room_data[p] = (port_trk_free_i[p] > TrkFreeW'(in_pipe[p]) + TrkFreeW'(TrkReserve)) &&
                     (port_arq_free_i[p] > ArqCntW'(in_pipe[p]));
    end
  end

  // ===========================================================================
  // Stream selection
  // ===========================================================================

  logic [NumStreams-1:0][AxiPorts-1:0] ok_ports;
  logic [NumStreams-1:0]               eligible;
  logic                                any_req;
  logic [StreamW-1:0]                  grant;
  logic [PortW-1:0]                    rr_port;
  logic [PortW-1:0]                    port_pick;

  always_comb begin
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if ((s == DescStream) || (s == ConstStream)) begin
        ok_ports[s] = req_ports_i[s] & room_any;
      end else begin
        ok_ports[s] = req_ports_i[s] & room_data;
      end
      eligible[s] = req_valid_i[s] && (ok_ports[s] != '0);
    end
  end

  always_comb begin
    logic [StreamW:0] idx;
    any_req = 1'b0;
    grant   = '0;
    for (int unsigned i = 0; i < NumStreams; i++) begin
      idx = {1'b0, rr_stream_q} + (StreamW + 1)'(i);
      if (idx >= (StreamW + 1)'(NumStreams)) begin
        idx = idx - (StreamW + 1)'(NumStreams);
      end
      if (!any_req && eligible[idx[StreamW-1:0]]) begin
        any_req = 1'b1;
        grant   = idx[StreamW-1:0];
      end
    end
  end

  // data bursts rotate over the ports apart from trailers and descriptors
  assign rr_port = (req_i[grant].kind == KindData) ? rr_data_q : rr_misc_q;

  always_comb begin
    logic [PortW-1:0] idx;
    logic             found;
    found     = 1'b0;
    port_pick = '0;
    for (int unsigned i = 0; i < AxiPorts; i++) begin
      idx = rr_port + PortW'(i);
      if (!found && ok_ports[grant][idx]) begin
        found     = 1'b1;
        port_pick = idx;
      end
    end
  end

  always_comb begin
    sel_o = '0;
    if (any_req) begin
      sel_o[grant] = 1'b1;
    end
  end

  assign sel_port_o  = port_pick;
  assign s1_d.valid  = any_req;
  assign s1_d.stream = grant;
  assign s1_d.port   = port_pick;
  assign s1_d.req    = req_i[grant];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_stream_q <= '0;
      rr_data_q   <= '0;
      rr_misc_q   <= '0;
    end else if (any_req) begin
      rr_stream_q <= (grant == StreamW'(NumStreams - 1)) ? '0 : grant + 1'b1;
      if (req_i[grant].kind == KindData) begin
        rr_data_q <= port_pick + 1'b1;
      end else begin
        rr_misc_q <= port_pick + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Addresses
  // ===========================================================================

  // Bursts are 1 KiB aligned and a trailer is the first 64 bytes of its KiB,
  // so the end offsets are formed by bit placement instead of an adder.
  logic [OffBytesW-1:0] off_bytes;
  logic [OffBytesW-1:0] end_bytes;

  assign off_bytes = {1'b0, s1_q.req.offset, 10'h000};
  assign end_bytes = (s1_q.req.kind == KindTrailer) ? {1'b0, s1_q.req.offset, 10'h040}
                                                    : {(CursorW + 1)'(s1_q.req.offset) + 1'b1, 10'h000};

  always_comb begin
    s2_d              = '0;
    s2_d.valid        = s1_q.valid;
    s2_d.stream       = s1_q.stream;
    s2_d.port         = s1_q.port;
    s2_d.kind         = s1_q.req.kind;
    s2_d.limb         = s1_q.req.limb;
    s2_d.burst        = s1_q.req.burst;
    s2_d.job          = s1_q.req.job;
    s2_d.attempt      = s1_q.req.attempt;
    s2_d.page         = s1_q.req.page;
    s2_d.slot         = s1_q.req.slot;
    s2_d.mem_addr     = s1_q.req.mem_base + MemAguW'(off_bytes);
    s2_d.mem_end      = s1_q.req.mem_base + MemAguW'(end_bytes);
    s2_d.reg_addr     = s1_q.req.reg_base + RegAguW'({s1_q.req.offset, 8'h00});
    s2_d.reg_end      = s1_q.req.reg_base + RegAguW'(s1_q.req.granule_words);
    s2_d.region_words = s1_q.req.region_words;
    s2_d.extent_lo    = s1_q.req.extent_lo;
    s2_d.extent_hi    = s1_q.req.extent_hi;
  end

  // ===========================================================================
  // Extent and region checks
  // ===========================================================================

  localparam logic [MemAguW-1:0] AddrSpace = MemAguW'(1) << AxiAddrW;

  always_comb begin
    s3_d           = '0;
    s3_d.valid     = s2_q.valid;
    s3_d.stream    = s2_q.stream;
    s3_d.port      = s2_q.port;
    s3_d.kind      = s2_q.kind;
    s3_d.limb      = s2_q.limb;
    s3_d.burst     = s2_q.burst;
    s3_d.job       = s2_q.job;
    s3_d.attempt   = s2_q.attempt;
    s3_d.page      = s2_q.page;
    s3_d.slot      = s2_q.slot;
    s3_d.mem_addr  = s2_q.mem_addr;
    s3_d.reg_addr  = s2_q.reg_addr;
    s3_d.extent_ok = (s2_q.kind == KindDesc) ||
                     ((s2_q.mem_addr >= s2_q.extent_lo) && (s2_q.mem_end <= s2_q.extent_hi) &&
                      (s2_q.mem_end <= AddrSpace));
    s3_d.region_ok = (s2_q.kind != KindData) ||
                     (s2_q.reg_end <= RegAguW'(s2_q.region_words));
  end

  // ===========================================================================
  // Placement
  // ===========================================================================

  logic s3_drop;
  logic s3_fail;
  logic placed;

  assign s3_drop = s3_q.valid && drop_i[s3_q.stream];
  assign s3_fail = s3_q.valid && !s3_drop && !(s3_q.extent_ok && s3_q.region_ok);
  assign placed  = s3_q.valid && !s3_drop && !s3_fail;

  always_comb begin
    port_valid_o = '0;
    if (placed) begin
      port_valid_o[s3_q.port] = 1'b1;
    end
  end

  always_comb begin
    port_trk_o         = '0;
    port_trk_o.kind    = s3_q.kind;
    port_trk_o.stream  = s3_q.stream;
    port_trk_o.limb    = s3_q.limb;
    port_trk_o.job     = s3_q.job;
    port_trk_o.attempt = s3_q.attempt;
    port_trk_o.burst   = s3_q.burst;
    port_trk_o.blk     = s3_q.reg_addr[RelAddrW-1:8];
    port_trk_o.page    = s3_q.page;
    port_trk_o.slot    = s3_q.slot;
  end

  assign port_addr_o = s3_q.mem_addr[AxiAddrW-1:6];

  assign port_single_o = (s3_q.kind == KindTrailer);

  always_comb begin
    alloc_o = '0;
    if (placed) begin
      alloc_o[s3_q.stream] = 1'b1;
    end
  end

  // a selected burst that takes no tracker gives its port back here
  always_comb begin
    lost_o = '0;
    if (s3_q.valid && !placed) begin
      lost_o[s3_q.stream] = 1'b1;
    end
  end

  assign lost_port_o = s3_q.port;

  // the extent is checked first, the detail holds the failing address
  always_comb begin
    err_o         = '0;
    err_o.valid   = s3_fail;
    err_o.stream  = s3_q.stream;
    err_o.attempt = s3_q.attempt;
    err_o.limb    = s3_q.limb;
    if (!s3_q.extent_ok) begin
      err_o.cause  = CauseLoadExtent;
      err_o.detail = 64'(s3_q.mem_addr);
    end else begin
      err_o.cause  = CauseRegion;
      err_o.detail = 64'(s3_q.reg_addr);
    end
  end

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
    end else begin
      s1_q <= s1_d;
      s2_q <= s2_d;
      s3_q <= s3_d;
    end
  end

  always_comb begin
    pending_o = '0;
    if (s1_q.valid) pending_o[s1_q.stream] = 1'b1;
    if (s2_q.valid) pending_o[s2_q.stream] = 1'b1;
    if (s3_q.valid) pending_o[s3_q.stream] = 1'b1;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_req_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({req_valid_i, drop_i, port_ready_i}));

  a_sel_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(sel_o) && ((sel_o & ~req_valid_i) == '0));

  a_sel_port_allowed: assert property (@(posedge clk_i) disable iff (!rst_ni)
    any_req |-> req_ports_i[grant][sel_port_o]);

  // the room counted at selection means a placed burst is never refused
  a_port_takes: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(port_valid_o) && ((port_valid_o & ~port_ready_i) == '0));

  a_reserve_kept: assert property (@(posedge clk_i) disable iff (!rst_ni)
    placed && (s3_q.stream != StreamW'(DescStream)) && (s3_q.stream != StreamW'(ConstStream)) |->
      port_trk_free_i[s3_q.port] > TrkFreeW'(TrkReserve));

  a_lost_or_placed: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(lost_o | alloc_o) && ((lost_o & alloc_o) == '0));

  a_placed_region: assert property (@(posedge clk_i) disable iff (!rst_ni)
    placed && (s3_q.kind == KindData) |-> s3_q.reg_addr < RegAguW'(1 << RelAddrW));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
