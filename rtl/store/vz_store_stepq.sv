// =============================================================================
// vz_store_stepq.sv : STORE step queue with per-job drop
// =============================================================================

module vz_store_stepq
  import vz_pkg::*;
  import vz_store_pkg::*;
#(
  parameter int unsigned Depth = 4
) (
  input  logic               clk_i,
  input  logic               rst_ni,

  // dispatch
  input  step_cmd_t          step_cmd_i,
  input  logic               step_valid_i,
  output logic               step_ready_o,

  // head for address generation
  output logic               head_valid_o,
  output logic               head_kill_o,
  output st_step_t           head_o,
  input  logic               pop_i,

  // job state
  input  logic [NumJobs-1:0] abort_i,
  output logic [NumJobs-1:0] busy_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  // ===========================================================================
  // Record decode
  // ===========================================================================

  // reserved words and the LOAD extent are not used by a STORE
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic st_step_t decode(input step_cmd_t cmd);
    xfer_rec_t rec;
    st_step_t  step;
    rec                  = xfer_rec_t'(cmd.rec);
    step.job             = cmd.job;
    step.attempt         = cmd.attempt;
    step.step            = cmd.step;
    step.log_n           = cmd.log_n;
    step.region_base     = cmd.region_base;
    step.region_slots    = cmd.region_slots;
    step.window_base_kib = cmd.window_base[AxiAddrW-1:10];
    step.window_len_kib  = cmd.window_len_kib;
    step.limb_count      = rec.common.limb_count;
    step.first_mod       = rec.common.first_mod;
    step.producer        = rec.common.producer;
    step.has_producer    = rec.common.has_producer;
    step.sync_whole      = rec.common.sync_whole;
    step.granule_burst   = rec.granule_burst;
    step.mem_mode        = agu_mode_e'(rec.mem_mode);
    step.reg_mode        = agu_mode_e'(rec.reg_mode);
    step.mem_rc_bits     = rec.mem_rc_bits;
    step.reg_rc_bits     = rec.reg_rc_bits;
    step.mem_base        = {rec.mem_base_hi, rec.mem_base_lo};
    step.mem_index       = rec.mem_index;
    step.mem_incr        = rec.mem_incr;
    step.mem_mod_len     = rec.mem_mod_len;
    step.reg_base        = rec.reg_base;
    step.reg_index       = rec.reg_index;
    step.reg_incr        = rec.reg_incr;
    step.reg_mod_len     = rec.reg_mod_len;
    return step;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Queue
  // ===========================================================================

  logic                     run_q;
  logic [Depth-1:0]         valid_q;
  logic [Depth-1:0]         kill_q;
  logic [Depth-1:0][JobW-1:0] job_q;
  st_step_t                 entry_q [Depth];
  logic [PtrW-1:0]          wr_ptr_q;
  logic [PtrW-1:0]          rd_ptr_q;
  logic [CountW-1:0]        count_q;
  logic                     push;
  logic                     pop;

  assign step_ready_o = run_q && (count_q != CountW'(Depth));
  assign push         = step_valid_i && step_ready_o;
  assign pop          = pop_i && head_valid_o;

  assign head_valid_o = valid_q[rd_ptr_q];
  assign head_kill_o  = kill_q[rd_ptr_q];
  assign head_o       = entry_q[rd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q    <= 1'b0;
      valid_q  <= '0;
      kill_q   <= '0;
      job_q    <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      run_q <= 1'b1;

      // a step of an aborted job is never started
      for (int i = 0; i < Depth; i++) begin
        if (valid_q[i] && abort_i[job_q[i]]) begin
          kill_q[i] <= 1'b1;
        end
      end

      if (pop) begin
        valid_q[rd_ptr_q] <= 1'b0;
        rd_ptr_q          <= (rd_ptr_q == PtrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      end

      if (push) begin
        valid_q[wr_ptr_q] <= 1'b1;
        kill_q[wr_ptr_q]  <= abort_i[step_cmd_i.job];
        job_q[wr_ptr_q]   <= step_cmd_i.job;
        wr_ptr_q          <= (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end

      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[wr_ptr_q] <= decode(step_cmd_i);
    end
  end

  // ===========================================================================
  // Busy
  // ===========================================================================

  // the head stays busy while it is being torn down, dropped steps behind it do not
  always_comb begin
    busy_o = '0;
    for (int i = 0; i < Depth; i++) begin
      if (valid_q[i] && (!kill_q[i] || (PtrW'(i) == rd_ptr_q))) begin
        busy_o[job_q[i]] = 1'b1;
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

  a_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({step_valid_i, pop_i}));

  a_opcode: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> step_cmd_i.rec[0][7:0] == OpStore);

  a_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q == CountW'($countones(valid_q)));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
