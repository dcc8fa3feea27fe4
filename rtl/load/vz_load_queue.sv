// =============================================================================
// vz_load_queue.sv : LOAD step queue with abort drop
// =============================================================================

module vz_load_queue
  import vz_pkg::*;
  import vz_load_pkg::*;
#(
  parameter int unsigned Depth = 2
) (
  input  logic               clk_i,
  input  logic               rst_ni,

  // steps in
  input  logic               in_valid_i,
  output logic               in_ready_o,
  input  load_step_t         in_step_i,

  // head
  output logic               out_valid_o,
  output load_step_t         out_step_o,
  input  logic               out_pop_i,

  // job state
  input  logic [NumJobs-1:0] abort_i,
  output logic [NumJobs-1:0] busy_o
);

  logic       [Depth-1:0] valid_q;
  load_step_t [Depth-1:0] step_q;
  logic       [Depth-1:0] valid_d;
  load_step_t [Depth-1:0] step_d;
  logic       [Depth-1:0] keep;
  logic                   push;

  assign in_ready_o  = !valid_q[Depth-1];
  assign push        = in_valid_i && in_ready_o;
  assign out_valid_o = valid_q[0] && !abort_i[step_q[0].job];
  assign out_step_o  = step_q[0];

  // ===========================================================================
  // Compaction
  // ===========================================================================

  // Entries of an aborted job leave from any position, so the survivors are
  // packed towards the head every cycle and the head is always entry 0.
  always_comb begin
    int unsigned fill;
    fill    = 0;
    valid_d = '0;
    step_d  = step_q;
    for (int unsigned i = 0; i < Depth; i++) begin
      keep[i] = valid_q[i] && !abort_i[step_q[i].job] && !((i == 0) && out_pop_i);
      if (keep[i]) begin
        valid_d[fill] = 1'b1;
        step_d[fill]  = step_q[i];
        fill++;
      end
    end
    if (push) begin
      valid_d[fill] = 1'b1;
      step_d[fill]  = in_step_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    step_q <= step_d;
  end

  // ===========================================================================
  // Busy
  // ===========================================================================

  always_comb begin
    busy_o = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (valid_q[i]) begin
        busy_o[step_q[i].job] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_ctrl_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({in_valid_i, out_pop_i}));

  a_pop_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_pop_i |-> out_valid_o);

  a_packed: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((valid_q + 1'b1) & valid_q) == '0);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
