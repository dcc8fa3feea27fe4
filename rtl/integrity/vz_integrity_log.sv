// =============================================================================
// vz_integrity_log.sv : fault-record queue, all records of a cycle
// =============================================================================

module vz_integrity_log
  import vz_pkg::*;
#(
  parameter int unsigned                 Depth     = 32,
  parameter int unsigned                 OverflowW = 16,
  parameter logic        [NumErrSrc-1:0] NoJobSrc  = ErrNoJobSrc,

  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // record of a job retired FAULT
  input logic       job_valid_i,
  input fault_rec_t job_rec_i,

  // error events, of which those without a job are taken
  input err_event_t [NumErrSrc-1:0] err_event_i,

  // head record and counts
  input  logic                       pop_i,
  output fault_rec_t                 head_o,
  output logic       [   CountW-1:0] count_o,
  output logic       [OverflowW-1:0] overflow_o,
  output logic                       push_o
);

  // inputs of one cycle and the ways that take them together
  localparam int unsigned NumNoJob = $countones(NoJobSrc);
  localparam int unsigned NumIn = NumNoJob + 1;
  localparam int unsigned RankW = $clog2(NumIn + 1);
  localparam int unsigned LostW = RankW;
  localparam int unsigned Ways = (NumIn > 2) ? 2 ** $clog2(NumIn) : 2;
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned WayDepth = Depth / Ways;
  localparam int unsigned WayCountW = $clog2(WayDepth + 1);

  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  // source of the k-th input without a job
  function automatic int unsigned in_src(input int unsigned k);
    int unsigned seen;
    int unsigned src;
    seen = 0;
    src  = 0;
    for (int s = 0; s < NumErrSrc; s++) begin
      if (NoJobSrc[s]) begin
        if (seen == k) begin
          src = s;
        end
        seen++;
      end
    end
    return src;
  endfunction

  // fields of a record without a job
  typedef struct packed {
    logic [QueueW-1:0] queue_num;
    logic [7:0]        cause;
    logic [StepW-1:0]  step;
    logic [LimbW-1:0]  limb;
    logic [63:0]       detail;
  } loose_t;

  // queue errors name their queue and carry the ring index in the detail
  function automatic logic queue_cause(input logic [7:0] cause);
    return (cause == 8'(CauseDescChecksum)) || (cause == 8'(CauseCplWrite)) ||
           (cause == 8'(CauseDescRead));
  endfunction

  function automatic fault_rec_t loose_record(input loose_t loose, input int unsigned src);
    fault_rec_t rec;
    rec        = '0;
    rec.cause  = loose.cause;
    rec.unit   = vz_err_unit(src);
    rec.step   = loose.step;
    rec.limb   = loose.limb;
    rec.detail = loose.detail;
    if (queue_cause(loose.cause)) begin
      rec.queue      = loose.queue_num;
      rec.ring_index = loose.detail[RingPtrW-1:0];
    end
    return rec;
  endfunction

  // ===========================================================================
  // Records of the cycle
  // ===========================================================================

  // Every record is registered in the cycle of its event and enters the
  // queue in the next one, the job record first and then the sources in
  // index order. The ways take all of them together, so no record waits.
  logic                      job_valid_q;
  fault_rec_t                job_rec_q;
  logic       [NumNoJob-1:0] loose_valid_q;
  loose_t     [NumNoJob-1:0] loose_q;
  logic       [   NumIn-1:0] in_valid;
  fault_rec_t [   NumIn-1:0] in_rec;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q   <= 1'b0;
      loose_valid_q <= '0;
    end else begin
      job_valid_q <= job_valid_i;
      for (int k = 0; k < NumNoJob; k++) begin
        loose_valid_q[k] <= err_event_i[in_src(k)].valid && !err_event_i[in_src(k)].has_job;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_i) begin
      job_rec_q <= job_rec_i;
    end
    for (int k = 0; k < NumNoJob; k++) begin
      if (err_event_i[in_src(k)].valid) begin
        loose_q[k] <= '{
          queue_num: err_event_i[in_src(k)].queue,
          cause: err_event_i[in_src(k)].cause,
          step: err_event_i[in_src(k)].step,
          limb: err_event_i[in_src(k)].limb,
          detail: err_event_i[in_src(k)].detail
        };
      end
    end
  end

  assign in_valid[0] = job_valid_q;
  assign in_rec[0]   = job_rec_q;

  for (genvar k = 0; k < NumNoJob; k++) begin : g_in
    assign in_valid[k+1] = loose_valid_q[k];
    assign in_rec[k+1]   = loose_record(loose_q[k], in_src(k));
  end

  // ===========================================================================
  // Push into the ways
  // ===========================================================================

  // Records go to the ways in turn, so the record behind the head is
  // always at the next way's output.
  logic                                   pop;
  logic       [  WayW-1:0]                wr_way_q;
  logic       [  WayW-1:0]                rd_way_q;
  logic       [CountW-1:0]                count_q;
  logic       [CountW-1:0]                room;
  logic       [ NumIn-1:0]                keep;
  logic       [ NumIn-1:0][    RankW-1:0] rank;
  logic       [ RankW-1:0]                num_valid;
  logic       [ RankW-1:0]                num_keep;
  logic       [  Ways-1:0]                way_wr;
  fault_rec_t [  Ways-1:0]                way_data;
  logic       [  Ways-1:0]                way_ready;
  logic       [  Ways-1:0]                way_valid;
  fault_rec_t [  Ways-1:0]                way_out;
  logic       [  Ways-1:0][WayCountW-1:0] way_count;

  // A record that finds the queue full is dropped even when the head is
  // popped in the same cycle, so the room is known from flops alone.
  assign room = FullCount - count_q;

  always_comb begin
    num_valid = '0;
    num_keep  = '0;
    for (int k = 0; k < NumIn; k++) begin
      rank[k]   = num_valid;
      keep[k]   = in_valid[k] && (CountW'(num_valid) < room);
      num_valid = num_valid + RankW'(in_valid[k]);
      num_keep  = num_keep + RankW'(keep[k]);
    end
  end

  always_comb begin
    way_wr   = '0;
    way_data = '0;
    for (int b = 0; b < Ways; b++) begin
      for (int k = 0; k < NumIn; k++) begin
        if (keep[k] && (WayW'(wr_way_q + WayW'(rank[k])) == WayW'(b))) begin
          way_wr[b]   = 1'b1;
          way_data[b] = way_data[b] | in_rec[k];
        end
      end
    end
  end

  assign pop = pop_i && (count_q != '0);

  for (genvar b = 0; b < Ways; b++) begin : g_way
    vz_fifo #(
      .Depth (WayDepth),
      .data_t(fault_rec_t)
    ) u_way (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (way_wr[b]),
      .in_ready_o (way_ready[b]),
      .in_data_i  (way_data[b]),
      .out_valid_o(way_valid[b]),
      .out_ready_i(pop && (rd_way_q == WayW'(b))),
      .out_data_o (way_out[b]),
      .count_o    (way_count[b])
    );
  end

  // ===========================================================================
  // Head and count after the edge
  // ===========================================================================

  // The read path takes head and count from flops, so they are loaded with
  // the queue's state after this edge. The pop arrives late from the APB
  // request and only selects between values built from earlier signals.
  logic       [CountW-1:0] count_pushed;
  logic       [CountW-1:0] count_next;
  fault_rec_t              first_rec;
  fault_rec_t              head_q;
  fault_rec_t              head_pushed;
  fault_rec_t              head_kept;
  fault_rec_t              head_popped;

  // the first record of the cycle is never dropped while the queue is short
  always_comb begin
    first_rec = '0;
    for (int k = NumIn - 1; k >= 0; k--) begin
      if (in_valid[k]) begin
        first_rec = in_rec[k];
      end
    end
  end

  assign head_pushed  = first_rec;
  assign head_kept    = (count_q != '0) ? head_q : head_pushed;
  assign head_popped  = (count_q > CountW'(1)) ? way_out[WayW'(rd_way_q + 1'b1)] : head_pushed;
  assign count_pushed = count_q + CountW'(num_keep);
  assign count_next   = pop ? count_pushed - 1'b1 : count_pushed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_way_q <= '0;
      rd_way_q <= '0;
      count_q  <= '0;
      head_q   <= '0;
    end else begin
      wr_way_q <= wr_way_q + WayW'(num_keep);
      rd_way_q <= rd_way_q + WayW'(pop);
      count_q  <= count_next;
      head_q   <= pop ? head_popped : head_kept;
    end
  end

  assign head_o  = head_q;
  assign count_o = count_q;
  assign push_o  = |in_valid;

  // ===========================================================================
  // Dropped records
  // ===========================================================================

  logic [LostW-1:0] lost_count;

  assign lost_count = LostW'(num_valid - num_keep);

  // The count is loaded with its next value, so a drop shows in the cycle
  // after its edge as the queue does.
  logic [OverflowW-1:0] overflow_q;
  logic [OverflowW-1:0] overflow_next;
  logic [  OverflowW:0] overflow_sum;

  assign overflow_sum  = {1'b0, overflow_q} + (OverflowW + 1)'(lost_count);
  assign overflow_next = overflow_sum[OverflowW] ? '1 : overflow_sum[OverflowW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= '0;
    end else begin
      overflow_q <= overflow_next;
    end
  end

  assign overflow_o = overflow_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  if ((Depth < Ways) || (Depth % Ways != 0)) begin : gen_depth_check
    $error("vz_integrity_log: Depth must be a multiple of the way count");
  end

  if (NumNoJob < 1) begin : gen_source_check
    $error("vz_integrity_log: NoJobSrc must name a source");
  end

  if (OverflowW <= LostW) begin : gen_overflow_check
    $error("vz_integrity_log: OverflowW must exceed the lost count width");
  end

  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  for (genvar s = 0; s < NumErrSrc; s++) begin : g_src_check
    if (!NoJobSrc[s]) begin : g_job_only
      a_job_only_source: assert property (@(posedge clk_i) disable iff (!rst_ni)
        err_event_i[s].valid |-> err_event_i[s].has_job);
    end
  end

  for (genvar b = 0; b < Ways; b++) begin : g_way_check
    a_way_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
      way_wr[b] |-> way_ready[b]);

    // the way k places after the head holds the records k, k + Ways, ...
    a_ways_in_turn: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(way_count[WayW'(rd_way_q + WayW'(b))]) ==
        (32'(count_q) + Ways - 1 - b) / Ways);
  end

  a_keep_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) + 32'(num_keep) <= Depth);

  a_drop_only_full: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (num_keep != num_valid) |-> (count_pushed == FullCount));

  a_head_matches_ways: assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_o == (way_valid[rd_way_q] ? way_out[rd_way_q] : '0));

  a_head_zero_empty: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_q == '0) |-> (head_q == '0));

  a_inputs_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({job_valid_i, pop_i, in_valid}));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
