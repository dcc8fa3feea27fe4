// =============================================================================
// vz_step_queue.sv : step queue of a compute unit
// =============================================================================

// Entries are killed and counted as busy by the job number at bit JobLsb of
// step_t, which by default is the type's leading field.
module vz_step_queue #(
  parameter type         step_t  = logic [31:0],
  parameter int unsigned Depth   = 2,
  parameter int unsigned NumJobs = 32,
  parameter int unsigned JobW    = $clog2(NumJobs),
  parameter int unsigned JobLsb  = $bits(step_t) - JobW,

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // steps
  input  step_t step_i,
  input  logic  step_valid_i,
  output logic  step_ready_o,

  // job state
  input  logic [NumJobs-1:0] abort_i,
  output logic [NumJobs-1:0] busy_o,

  // head step
  output logic  head_valid_o,
  output logic  head_dead_o,
  output step_t head_o,
  input  logic  pop_i
);

  step_t            queue_q       [Depth];
  logic [Depth-1:0] queue_valid_q;
  logic [Depth-1:0] queue_kill_q;
  logic [ PtrW-1:0] head_q;
  logic [ PtrW-1:0] tail_q;
  logic             push;

  // ===========================================================================
  // Pointers and kill flags
  // ===========================================================================

  // no command is taken while in reset
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign step_ready_o = run_q && !queue_valid_q[tail_q];
  assign push         = step_valid_i && step_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      queue_kill_q  <= '0;
      head_q        <= '0;
      tail_q        <= '0;
    end else begin
      for (int unsigned e = 0; e < Depth; e++) begin
        if (queue_valid_q[e] && abort_i[queue_q[e][JobLsb+:JobW]]) begin
          queue_kill_q[e] <= 1'b1;
        end
      end
      if (pop_i) begin
        queue_valid_q[head_q] <= 1'b0;
        head_q                <= head_q + 1'b1;
      end
      if (push) begin
        queue_valid_q[tail_q] <= 1'b1;
        queue_kill_q[tail_q]  <= 1'b0;
        tail_q                <= tail_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[tail_q] <= step_i;
    end
  end

  assign head_valid_o = queue_valid_q[head_q];
  assign head_dead_o  = queue_kill_q[head_q] || abort_i[queue_q[head_q][JobLsb+:JobW]];
  assign head_o       = queue_q[head_q];

  // ===========================================================================
  // Busy
  // ===========================================================================

  always_comb begin
    busy_o = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (queue_valid_q[e] && !queue_kill_q[e]) begin
        busy_o[queue_q[e][JobLsb+:JobW]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  if ((Depth < 2) || ((Depth & (Depth - 1)) != 0)) begin : gen_depth_check
    $error("vz_step_queue: Depth must be a power of two of at least 2");
  end

  if ((JobLsb + JobW) > $bits(step_t)) begin : gen_job_check
    $error("vz_step_queue: the job field lies outside step_t");
  end

  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({step_valid_i, pop_i}));

  a_pop_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_i |-> head_valid_o);

  // entries fill from the head, so an empty head means an empty queue
  a_head_first: assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_o || (queue_valid_q == '0));

  a_tail_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !queue_valid_q[tail_q] || (&queue_valid_q));

  a_head_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_o && !pop_i |=> head_valid_o && $stable(head_o));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
