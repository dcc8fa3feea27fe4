// =============================================================================
// vz_bcu_queue.sv : step decode and queue of the conversion unit
// =============================================================================

module vz_bcu_queue
  import vz_pkg::*;
  import vz_bcu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // steps
  // the window fields of the command belong to the transfer units
  /* verilator lint_off UNUSEDSIGNAL */
  input  step_cmd_t step_cmd_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic      step_valid_i,
  output logic      step_ready_o,

  // job state
  input  logic [NumJobs-1:0] abort_i,
  output logic [NumJobs-1:0] busy_o,

  // head step
  output logic  head_valid_o,
  output logic  head_dead_o,
  output step_t head_o,
  input  logic  pop_i
);

  // ===========================================================================
  // Step decode
  // ===========================================================================

  // words 6 to 15 of the record are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  bcu_rec_t rec;
  /* verilator lint_on UNUSEDSIGNAL */
  step_t    in_step;
  kind_e    in_kind;

  assign rec = bcu_rec_t'(step_cmd_i.rec);

  always_comb begin
    unique case (rec.common.opcode)
      OpBcuLinComb: in_kind = KindLinComb;
      OpBcuRescale: in_kind = KindRescale;
      default:      in_kind = KindExt;
    endcase
  end

  assign in_step = '{
          job: step_cmd_i.job,
          attempt: step_cmd_i.attempt,
          step: step_cmd_i.step,
          queue_index: step_cmd_i.queue,
          log_n: step_cmd_i.log_n,
          region: step_cmd_i.region_base,
          kind: in_kind,
          first_mod: rec.common.first_mod,
          src_mod: rec.src_mod,
          limbs: rec.common.limb_count,
          sources: rec.src_count,
          slot_in: rec.slot_in,
          slot_out: rec.slot_out,
          slot_tmp: rec.slot_tmp,
          const_addr: {rec.const_addr_hi, rec.const_addr_lo}
      };

  // ===========================================================================
  // Queue
  // ===========================================================================

  vz_step_queue #(
    .step_t (step_t),
    .Depth  (QueueDepth),
    .NumJobs(NumJobs),
    .JobW   (JobW)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .step_i      (in_step),
    .step_valid_i(step_valid_i),
    .step_ready_o(step_ready_o),
    .abort_i     (abort_i),
    .busy_o      (busy_o),
    .head_valid_o(head_valid_o),
    .head_dead_o (head_dead_o),
    .head_o      (head_o),
    .pop_i       (pop_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  logic push;

  assign push = step_valid_i && step_ready_o;

  a_bcu_opcode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> (rec.common.opcode inside {OpBcuExt, OpBcuRescale, OpBcuLinComb}));

  a_log_n_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> (step_cmd_i.log_n >= LogNW'(LogNMin)) && (step_cmd_i.log_n <= LogNW'(LogNMax)));

  a_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> (rec.common.limb_count != '0) && (rec.common.limb_count <= LimbW'(MaxLimbs)) &&
      ((in_kind == KindRescale) ? ((rec.src_count == '0) && (rec.common.limb_count > 1)) :
        ((rec.src_count != '0) && (rec.src_count <= SrcCountW'(MaxTerms)))));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
