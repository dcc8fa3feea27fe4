// =============================================================================
// vz_vmu_const.sv : VMU_MULC constant request and constant store
// =============================================================================

// A VMU_MULC step requests its block when it starts. Beats of that step's
// job attempt are written as they come, only the eight that can hold
// constant pairs, and the store is ready after the done pulse. The request
// is withdrawn when the job is aborted before it was taken.
module vz_vmu_const
  import vz_pkg::*;
  import vz_vmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // step start; the request takes the job, size, address and first modulus
  input logic                     start_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input step_info_t               info_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic       [NumJobs-1:0] abort_i,

  // load engine constant context
  output const_req_t  const_req_o,
  input  logic        const_req_ready_i,
  input  const_beat_t const_beat_i,

  // limb set-up
  output logic                     ready_o,
  input  logic                     rd_i,
  input  logic [    ConstRowW-1:0] rd_row_i,
  output logic [ConstBeatBits-1:0] rd_data_o
);

  // ===========================================================================
  // Request and owner
  // ===========================================================================

  logic       req_valid_q;
  logic       own_valid_q;
  logic       done_q;
  const_req_t req_q;
  logic       take;
  logic       owned_beat;

  assign take = req_valid_q && const_req_ready_i;
  assign owned_beat = own_valid_q && !req_valid_q && (const_beat_i.job == req_q.job) &&
                      (const_beat_i.attempt == req_q.attempt);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      own_valid_q <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      if (start_i && (info_i.op == VMulC)) begin
        req_valid_q <= 1'b1;
        own_valid_q <= 1'b1;
        done_q      <= 1'b0;
      end else if (own_valid_q && abort_i[req_q.job]) begin
        req_valid_q <= 1'b0;
        own_valid_q <= 1'b0;
      end else begin
        if (take) begin
          req_valid_q <= 1'b0;
        end
        if (owned_beat && const_beat_i.done) begin
          done_q <= 1'b1;
        end
      end
    end
  end

  // one burst holds the 2*LIMB_COUNT words of any step
  always_ff @(posedge clk_i) begin
    if (start_i && (info_i.op == VMulC)) begin
      req_q <= '{
          valid: 1'b1,
          job: info_i.owner.job,
          attempt: info_i.owner.attempt,
          step: info_i.owner.step,
          queue: info_i.owner.queue_index,
          log_n: info_i.log_n,
          addr: info_i.src_addr,
          bursts: ConstBurstW'(1),
          mod_index: info_i.first_mod
      };
    end
  end

  always_comb begin
    const_req_o       = req_q;
    const_req_o.valid = req_valid_q;
  end

  assign ready_o = own_valid_q && done_q;

  // ===========================================================================
  // Store
  // ===========================================================================

  logic wr;

  assign wr = const_beat_i.valid && owned_beat && !done_q &&
              (const_beat_i.beat < ConstBeatW'(ConstRows));

  vz_ram_1r1w #(
    .Depth(ConstRows),
    .Width(ConstBeatBits)
  ) u_ram (
    .clk_i    (clk_i),
    .wr_en_i  (wr),
    .wr_addr_i(ConstRowW'(const_beat_i.beat)),
    .wr_data_i(const_beat_i.data),
    .rd_en_i  (rd_i),
    .rd_addr_i(rd_row_i),
    .rd_data_o(rd_data_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {const_req_ready_i, const_beat_i.valid, const_beat_i.done}
  ));

  a_hold_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    const_req_o.valid && !const_req_ready_i && !abort_i[req_q.job] && !start_i |=>
      const_req_o.valid && $stable(
      req_q
  ));

  a_read_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_i |-> ready_o);

  a_one_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && (info_i.op == VMulC) |-> !req_valid_q);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
