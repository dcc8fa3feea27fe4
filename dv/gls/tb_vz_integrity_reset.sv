// =============================================================================
// tb_vz_integrity_reset.sv : integrity netlist outputs known after reset
// =============================================================================

`timescale 1ns / 1ps

module tb_vz_integrity_reset;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 6;
  localparam real HalfPeriod = 1.389;

  logic clk;
  logic rst_n;
  int   errors;

  // ===========================================================================
  // Netlist, every input at zero
  // ===========================================================================

  vz_integrity dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .regs_i         ('0),
    .ctr_clear_i    ('0),
    .fault_pop_i    (1'b0),
    .status_o       (),
    .err_event_i    ('0),
    .ecc_corr_i     ('0),
    .job_start_i    ('0),
    .job_active_i   ('0),
    .job_progress_i ('0),
    .xfer_refused_i ('0),
    .unit_busy_i    ('0),
    .abort_mask_o   (),
    .close_req_i    ('0),
    .close_rsp_o    (),
    .job_retry_o    (),
    .job_fault_o    ()
  );

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // ===========================================================================
  // Output check
  // ===========================================================================

  // A reduction XOR is X when any bit is X or Z, which needs no port widths.
  task automatic check_output(input string name, input logic value);
    if (value === 1'bx) begin
      $display("X or Z on %s", name);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #(HalfPeriod / 2) rst_n = 1'b1;

    repeat (CheckCycles) begin
      @(negedge clk);
      check_output("status_o", ^dut.status_o);
      check_output("abort_mask_o", ^dut.abort_mask_o);
      check_output("close_rsp_o", ^dut.close_rsp_o);
      check_output("job_retry_o", ^dut.job_retry_o);
      check_output("job_fault_o", ^dut.job_fault_o);
    end

    $display("status_o     %h", dut.status_o);
    $display("abort_mask_o %h", dut.abort_mask_o);
    $display("close_rsp_o  %h", dut.close_rsp_o);
    $display("job_retry_o  %h", dut.job_retry_o);
    $display("job_fault_o  %h", dut.job_fault_o);
    if (errors == 0) begin
      $display("RESET RESULT: PASS after %0d cycles of reset, %0d cycles checked", ResetCycles,
               CheckCycles);
    end else begin
      $display("RESET RESULT: FAIL, %0d unknown output samples", errors);
    end
    $finish;
  end

endmodule
