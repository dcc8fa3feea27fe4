// =============================================================================
// vz_rst_sync.sv : reset synchronizer, asynchronous assert
// =============================================================================

module vz_rst_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  localparam int unsigned SyncStages = 2;

  logic [SyncStages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[SyncStages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[SyncStages-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // output low while the input reset is asserted
  a_rst_follows: assert property (@(posedge clk_i) !rst_ni |-> !rst_no);

  // release takes exactly two edges
  a_release: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(rst_no) |-> $past(rst_ni, SyncStages));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
