// =============================================================================
// cov_points.sv : test-plan cover points bound into the testbenches
// =============================================================================

// This file is placed ahead of the package on the Verilator command line, so
// the checkers import nothing. Record fields are decoded by their word and bit
// positions in the specification, and deep signals are reached by upward
// hierarchical names from the bound instance. A bind to a module that a
// testbench does not contain is ignored, so one file serves every testbench.
// No cover property sits in a generate loop, because Verilator merges the
// counters of loop iterations into one.

// =============================================================================
// Top level: error causes reported in completion and fault records
// =============================================================================

module vz_cov_top (
  input logic        clk_i,
  input logic        rst_ni,
  input logic        cpl_fire_i,
  input logic [31:0] cpl_word2_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic        push;
  logic [31:0] fault_word0;
  logic [31:0] seen;

  assign push        = u_integrity.u_log.push;
  assign fault_word0 = u_integrity.u_log.sel_rec[31:0];

  // completion record word 2 [15:8], fault record word 0 [15:8]
  always_comb begin
    seen = '0;
    if (cpl_fire_i && (cpl_word2_i[15:13] == '0)) seen[cpl_word2_i[12:8]] = 1'b1;
    if (push && (fault_word0[15:13] == '0)) seen[fault_word0[12:8]] = 1'b1;
  end

  // verilog_format: off
  c_cause_residue:        cover property (seen[1]);
  c_cause_ntt_sum:        cover property (seen[2]);
  c_cause_aut_sum:        cover property (seen[3]);
  c_cause_load_checksum:  cover property (seen[4]);
  c_cause_load_range:     cover property (seen[5]);
  c_cause_spad_ded:       cover property (seen[6]);
  c_cause_seed_ded:       cover property (seen[7]);
  c_cause_read_slverr:    cover property (seen[8]);
  c_cause_read_decerr:    cover property (seen[9]);
  c_cause_write_slverr:   cover property (seen[10]);
  c_cause_write_decerr:   cover property (seen[11]);
  c_cause_window:         cover property (seen[12]);
  c_cause_desc_checksum:  cover property (seen[13]);
  c_cause_watchdog:       cover property (seen[14]);
  c_cause_region:         cover property (seen[15]);
  c_cause_drain_timeout:  cover property (seen[16]);
  c_cause_load_extent:    cover property (seen[17]);
  c_cause_trailer:        cover property (seen[18]);
  c_cause_scrub_ded:      cover property (seen[19]);
  c_cause_mod_ded:        cover property (seen[20]);
  c_cause_cpl_write:      cover property (seen[21]);
  c_cause_desc_read:      cover property (seen[22]);
  c_cause_const_ded:      cover property (seen[23]);
  // verilog_format: on

endmodule

// =============================================================================
// Command processor: status codes, validation rules, rings and job table
// =============================================================================

module vz_cov_cmd (
  input logic        clk_i,
  input logic        rst_ni,
  input logic        cpl_fire_i,
  input logic [31:0] cpl_word2_i,
  input logic [ 5:0] jobs_used_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned NumQueues = 16;
  localparam int unsigned NumJobs = 32;

  logic [3:0] status;
  logic [7:0] rule;
  logic       invalid;
  logic       dr_full;
  logic       cr_full;

  assign status  = cpl_word2_i[3:0];
  assign rule    = cpl_word2_i[23:16];
  assign invalid = cpl_fire_i && (status == 4'd1);

  // ring fullness per queue
  always_comb begin
    dr_full = 1'b0;
    cr_full = 1'b0;
    for (int q = 0; q < NumQueues; q++) begin
      if (u_retire.queue_i[q].enable &&
          (17'(u_retire.queue_i[q].dr_tail - u_retire.queue_i[q].dr_head) ==
           (17'd1 << u_retire.queue_i[q].dr_size_log))) begin
        dr_full = 1'b1;
      end
      if (u_retire.head_done_i[q] &&
          (17'(u_retire.queue_i[q].cr_tail - u_retire.queue_i[q].cr_head) ==
           (17'd1 << u_retire.queue_i[q].cr_size_log))) begin
        cr_full = 1'b1;
      end
    end
  end

  // verilog_format: off
  c_status_ok:         cover property (cpl_fire_i && status == 4'd0);
  c_status_invalid:    cover property (invalid);
  c_status_fault:      cover property (cpl_fire_i && status == 4'd2);
  c_status_dependency: cover property (cpl_fire_i && status == 4'd3);

  c_rule_01: cover property (invalid && rule == 8'd1);
  c_rule_02: cover property (invalid && rule == 8'd2);
  c_rule_03: cover property (invalid && rule == 8'd3);
  c_rule_04: cover property (invalid && rule == 8'd4);
  c_rule_05: cover property (invalid && rule == 8'd5);
  c_rule_06: cover property (invalid && rule == 8'd6);
  c_rule_07: cover property (invalid && rule == 8'd7);
  c_rule_08: cover property (invalid && rule == 8'd8);
  c_rule_09: cover property (invalid && rule == 8'd9);
  c_rule_10: cover property (invalid && rule == 8'd10);
  c_rule_11: cover property (invalid && rule == 8'd11);
  c_rule_12: cover property (invalid && rule == 8'd12);
  c_rule_13: cover property (invalid && rule == 8'd13);
  c_rule_14: cover property (invalid && rule == 8'd14);

  c_dr_ring_full:     cover property (dr_full);
  c_cr_ring_full:     cover property (cr_full);
  c_job_table_full:   cover property (jobs_used_i == 6'(NumJobs));
  // verilog_format: on

endmodule

// =============================================================================
// Fault-record queue full
// =============================================================================

module vz_cov_fault_log (
  input logic clk_i,
  input logic rst_ni,
  input logic drop_i,
  input logic burst_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // verilog_format: off
  c_fault_queue_full: cover property (drop_i);
  c_fault_queue_burst: cover property (burst_i);
  // verilog_format: on

endmodule

// =============================================================================
// LOAD and STORE steps: address quad modes, granule and command backpressure
// =============================================================================

// step record word 2: [0] GRANULE, [2:1] MEM_MODE, [4:3] REG_MODE
module vz_cov_load_step (
  input logic        clk_i,
  input logic        rst_ni,
  input logic        valid_i,
  input logic        ready_i,
  input logic [31:0] word2_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic take;

  assign take = valid_i && ready_i;

  // verilog_format: off
  c_load_mem_linear:   cover property (take && word2_i[2:1] == 2'd0);
  c_load_mem_modulo:   cover property (take && word2_i[2:1] == 2'd1);
  c_load_mem_revcarry: cover property (take && word2_i[2:1] == 2'd2);
  c_load_reg_linear:   cover property (take && word2_i[4:3] == 2'd0);
  c_load_reg_modulo:   cover property (take && word2_i[4:3] == 2'd1);
  c_load_reg_revcarry: cover property (take && word2_i[4:3] == 2'd2);
  c_load_granule_limb: cover property (take && !word2_i[0]);
  c_load_granule_burst: cover property (take && word2_i[0]);
  c_load_step_queue_full: cover property (valid_i && !ready_i);
  // verilog_format: on

endmodule

module vz_cov_store_step (
  input logic        clk_i,
  input logic        rst_ni,
  input logic        valid_i,
  input logic        ready_i,
  input logic [31:0] word2_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic take;

  assign take = valid_i && ready_i;

  // verilog_format: off
  c_store_mem_linear:   cover property (take && word2_i[2:1] == 2'd0);
  c_store_mem_modulo:   cover property (take && word2_i[2:1] == 2'd1);
  c_store_mem_revcarry: cover property (take && word2_i[2:1] == 2'd2);
  c_store_reg_linear:   cover property (take && word2_i[4:3] == 2'd0);
  c_store_reg_modulo:   cover property (take && word2_i[4:3] == 2'd1);
  c_store_reg_revcarry: cover property (take && word2_i[4:3] == 2'd2);
  c_store_granule_limb: cover property (take && !word2_i[0]);
  c_store_granule_burst: cover property (take && word2_i[0]);
  c_store_step_queue_full: cover property (valid_i && !ready_i);
  // verilog_format: on

endmodule

// =============================================================================
// NTT steps: ring degrees and command backpressure
// =============================================================================

module vz_cov_ntt_step (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       valid_i,
  input logic       ready_i,
  input logic [4:0] log_n_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic take;

  assign take = valid_i && ready_i;

  // verilog_format: off
  c_ntt_log_n_12:  cover property (take && log_n_i == 5'd12);
  c_ntt_log_n_13:  cover property (take && log_n_i == 5'd13);
  c_ntt_log_n_14:  cover property (take && log_n_i == 5'd14);
  c_ntt_log_n_15:  cover property (take && log_n_i == 5'd15);
  c_ntt_log_n_16:  cover property (take && log_n_i == 5'd16);
  c_ntt_step_queue_full: cover property (valid_i && !ready_i);
  // verilog_format: on

endmodule

// =============================================================================
// Abort while an address is held on AR or AW
// =============================================================================

// The AR register keeps no job, so the job of the presented AR is taken here
// from the queue head when the register loads.
module vz_cov_load_port (
  input logic        clk_i,
  input logic        rst_ni,
  input logic        head_load_i,
  input logic        head_desc_i,
  input logic [ 4:0] head_job_i,
  input logic        ar_valid_i,
  input logic        ar_ready_i,
  input logic [31:0] abort_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic       held_desc_q;
  logic [4:0] held_job_q;
  logic       held_abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_desc_q <= 1'b0;
      held_job_q  <= '0;
    end else if (head_load_i) begin
      held_desc_q <= head_desc_i;
      held_job_q  <= head_job_i;
    end
  end

  assign held_abort = !held_desc_q && abort_i[held_job_q];

  // verilog_format: off
  c_abort_ar_held: cover property (ar_valid_i && !ar_ready_i && held_abort);
  // verilog_format: on

endmodule

module vz_cov_store_port (
  input logic        clk_i,
  input logic        rst_ni,
  input logic        aw_valid_i,
  input logic        aw_ready_i,
  input logic        aw_cpl_i,
  input logic [ 4:0] aw_job_i,
  input logic [31:0] abort_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // verilog_format: off
  c_abort_aw_held: cover property (aw_valid_i && !aw_ready_i && !aw_cpl_i && abort_i[aw_job_i]);
  // verilog_format: on

endmodule

// =============================================================================
// Vector, automorphism and conversion steps: opcodes and command backpressure
// =============================================================================

// step record word 0 [7:0] OPCODE
module vz_cov_vmu_step (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       valid_i,
  input logic       ready_i,
  input logic [7:0] opcode_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic take;

  assign take = valid_i && ready_i;

  // verilog_format: off
  c_vmu_op_add:          cover property (take && opcode_i == 8'h20);
  c_vmu_op_sub:          cover property (take && opcode_i == 8'h21);
  c_vmu_op_mul:          cover property (take && opcode_i == 8'h22);
  c_vmu_op_mulc:         cover property (take && opcode_i == 8'h23);
  c_vmu_op_mac:          cover property (take && opcode_i == 8'h24);
  c_vmu_op_mac_key:      cover property (take && opcode_i == 8'h25);
  c_vmu_step_queue_full: cover property (valid_i && !ready_i);
  // verilog_format: on

endmodule

module vz_cov_aut_step (
  input logic clk_i,
  input logic rst_ni,
  input logic valid_i,
  input logic ready_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // verilog_format: off
  c_aut_step_taken:      cover property (valid_i && ready_i);
  c_aut_step_queue_full: cover property (valid_i && !ready_i);
  // verilog_format: on

endmodule

module vz_cov_bcu_step (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       valid_i,
  input logic       ready_i,
  input logic [7:0] opcode_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic take;

  assign take = valid_i && ready_i;

  // verilog_format: off
  c_bcu_op_ext:          cover property (take && opcode_i == 8'h40);
  c_bcu_op_rescale:      cover property (take && opcode_i == 8'h41);
  c_bcu_op_lincomb:      cover property (take && opcode_i == 8'h42);
  c_bcu_step_queue_full: cover property (valid_i && !ready_i);
  // verilog_format: on

endmodule

// =============================================================================
// Key ring: reads held for an unlanded burst, slots refilled after release
// =============================================================================

module vz_cov_vmu_key (
  input logic clk_i,
  input logic rst_ni,
  input logic unlanded_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // verilog_format: off
  c_vmu_key_unlanded: cover property (unlanded_i);
  // verilog_format: on

endmodule

module vz_cov_load_key (
  input logic clk_i,
  input logic rst_ni,
  input logic refill_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // verilog_format: off
  c_load_key_refill: cover property (refill_i);
  // verilog_format: on

endmodule

// =============================================================================
// Load contexts: every LOAD context running, the key stream held at its
// window, constant blocks for both consumers
// =============================================================================

module vz_cov_load_ctx (
  input logic       clk_i,
  input logic       rst_ni,
  input logic [3:0] ctx_idle_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // verilog_format: off
  c_load_ctx_all_busy: cover property (ctx_idle_i == '0);
  // verilog_format: on

endmodule

module vz_cov_load_key_window (
  input logic clk_i,
  input logic rst_ni,
  input logic held_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // verilog_format: off
  c_load_key_window_held: cover property (held_i);
  // verilog_format: on

endmodule

// request 0 is the vector unit's, request 1 the conversion unit's
module vz_cov_load_const (
  input logic       clk_i,
  input logic       rst_ni,
  input logic [1:0] valid_i,
  input logic [1:0] ready_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // verilog_format: off
  c_load_const_vmu:  cover property (valid_i[0] && ready_i[0]);
  c_load_const_bcu:  cover property (valid_i[1] && ready_i[1]);
  c_load_const_both: cover property (valid_i == 2'b11);
  // verilog_format: on

endmodule

// =============================================================================
// Store limb entries: a first burst held by the fence or by a full table
// =============================================================================

module vz_cov_store_issue (
  input logic clk_i,
  input logic rst_ni,
  input logic want_i,
  input logic first_i,
  input logic older_i,
  input logic ent_free_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // verilog_format: off
  c_store_fence_held:   cover property (want_i && older_i);
  c_store_entries_full: cover property (want_i && first_i && !ent_free_i);
  // verilog_format: on

endmodule

// =============================================================================
// STORE step records: sharing, fill, producer waits and the retry fence
// =============================================================================

module vz_cov_store_steps #(
  parameter int unsigned NumRec  = 16,
  parameter int unsigned NumJobs = 32,
  parameter int unsigned JobW    = 5
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic [NumRec-1:0]            valid_i,
  input logic [NumRec-1:0]            ready_i,
  input logic [NumRec-1:0]            wait_i,
  input logic [NumRec-1:0]            serving_i,
  input logic [NumRec-1:0][JobW-1:0]  job_i,
  input logic [NumJobs-1:0]           stale_i,
  input logic [NumJobs-1:0]           room_i,
  input logic                         serve_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic [NumRec-1:0] waiting;
  logic [NumRec-1:0] fenced;

  // a record waiting for its producer, a ready record of a retried job held
  // while the old attempt's writes are outstanding
  always_comb begin
    for (int r = 0; r < NumRec; r++) begin
      waiting[r] = valid_i[r] && wait_i[r] && !ready_i[r] && !serving_i[r];
      fenced[r]  = valid_i[r] && ready_i[r] && !serving_i[r] && stale_i[job_i[r]];
    end
  end

  // verilog_format: off
  c_store_steps_two_of_job:  cover property (room_i != '1);
  c_store_steps_all_used:    cover property (valid_i == '1);
  c_store_steps_wait_served: cover property (serve_i && (waiting != '0));
  c_store_steps_fenced:      cover property (fenced != '0);
  // verilog_format: on

endmodule

// =============================================================================
// Constant block landed in the conversion unit
// =============================================================================

module vz_cov_bcu_const (
  input logic clk_i,
  input logic rst_ni,
  input logic landed_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // verilog_format: off
  c_bcu_const_landed: cover property (landed_i);
  // verilog_format: on

endmodule

// =============================================================================
// Error events of the automorphism and conversion units
// =============================================================================

module vz_cov_aut_err (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       valid_i,
  input logic [7:0] cause_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // verilog_format: off
  c_aut_err_residue:  cover property (valid_i && cause_i == 8'd1);
  c_aut_err_aut_sum:  cover property (valid_i && cause_i == 8'd3);
  c_aut_err_spad_ded: cover property (valid_i && cause_i == 8'd6);
  // verilog_format: on

endmodule

module vz_cov_bcu_err (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       valid_i,
  input logic [7:0] cause_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // verilog_format: off
  c_bcu_err_residue:   cover property (valid_i && cause_i == 8'd1);
  c_bcu_err_spad_ded:  cover property (valid_i && cause_i == 8'd6);
  c_bcu_err_mod_ded:   cover property (valid_i && cause_i == 8'd20);
  c_bcu_err_const_ded: cover property (valid_i && cause_i == 8'd23);
  // verilog_format: on

endmodule

// =============================================================================
// Scratchpad arbitration: full-side yields and the longest transfer wait
// =============================================================================

// A beat's wait runs from the cycle it is first presented to its grant, and
// blocked cycles do not count. Beside a full-side form alone a beat waits at
// most SpadYieldAfter (7) cycles, and a yield that closes gives the transfer
// client its share of eight beats or runs out of beats or cycles.
module vz_cov_spad_arb (
  input logic clk_i,
  input logic rst_ni
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned Groups = 8;
  localparam int unsigned LongestWait = 7;

  logic              rd_yield;
  logic              wr_yield;
  logic [Groups-1:0] rd_group;
  logic [Groups-1:0] wr_group;
  logic [Groups-1:0] rd_gnt;
  logic [Groups-1:0] wr_gnt;
  logic [       7:0] rd_wait_q [Groups];
  logic [       7:0] wr_wait_q [Groups];
  logic              rd_longest;
  logic              wr_longest;
  logic              rd_share;
  logic              wr_share;
  logic              rd_short;
  logic              wr_short;

  assign rd_yield = |(u_rd_side.yield & u_rd_side.valid_i) && !u_rd_side.block_i;
  assign wr_yield = |(u_wr_side.yield & u_wr_side.valid_i) && !u_wr_side.block_i;
  assign rd_group = u_rd_side.xfer_group;
  assign wr_group = u_wr_side.xfer_group;
  assign rd_gnt   = u_rd_side.xfer_gnt_o;
  assign wr_gnt   = u_wr_side.xfer_gnt_o;

  // closed yields, with their beats counted by the side
  assign rd_share = u_rd_side.yield_done_o && (u_rd_side.yield_beats_o >= 5'd8);
  assign wr_share = u_wr_side.yield_done_o && (u_wr_side.yield_beats_o >= 5'd8);
  assign rd_short = u_rd_side.yield_done_o && (u_rd_side.yield_beats_o < 5'd8);
  assign wr_short = u_wr_side.yield_done_o && (u_wr_side.yield_beats_o < 5'd8);

  // wait per group, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_wait_q <= '{default: '0};
      wr_wait_q <= '{default: '0};
    end else begin
      for (int g = 0; g < Groups; g++) begin
        if (!rd_group[g] || rd_gnt[g]) begin
          rd_wait_q[g] <= '0;
        end else if (!u_rd_side.block_i && rd_wait_q[g] != '1) begin
          rd_wait_q[g] <= rd_wait_q[g] + 1'b1;
        end
        if (!wr_group[g] || wr_gnt[g]) begin
          wr_wait_q[g] <= '0;
        end else if (!u_wr_side.block_i && wr_wait_q[g] != '1) begin
          wr_wait_q[g] <= wr_wait_q[g] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    rd_longest = 1'b0;
    wr_longest = 1'b0;
    for (int g = 0; g < Groups; g++) begin
      if (rd_gnt[g] && rd_wait_q[g] >= 8'(LongestWait)) rd_longest = 1'b1;
      if (wr_gnt[g] && wr_wait_q[g] >= 8'(LongestWait)) wr_longest = 1'b1;
    end
  end

  // verilog_format: off
  c_spad_rd_yield:        cover property (rd_yield);
  c_spad_wr_yield:        cover property (wr_yield);
  c_spad_rd_longest_wait: cover property (rd_longest);
  c_spad_wr_longest_wait: cover property (wr_longest);
  c_spad_rd_yield_share:  cover property (rd_share);
  c_spad_wr_yield_share:  cover property (wr_share);
  c_spad_rd_yield_short:  cover property (rd_short);
  c_spad_wr_yield_short:  cover property (wr_short);
  // verilog_format: on

endmodule

// =============================================================================
// Top-level testbench: reset in mid-traffic and the first access after it
// =============================================================================

module vz_cov_tb_top (
  input logic clk_i,
  input logic rst_ni,
  input logic in_reset_i,
  input logic psel_i
);

  default clocking @(posedge clk_i);
  endclocking

  logic traffic;

  assign traffic = (dut.u_cmd.jobs_used != '0) || (|dut.ar_valid) || (|dut.aw_valid) ||
                   (|dut.w_valid);

  // verilog_format: off
  c_reset_mid_traffic: cover property (rst_ni && traffic ##1 !rst_ni);
  c_apb_first_cycle_after_reset: cover property (in_reset_i ##1 !in_reset_i && psel_i);
  // verilog_format: on

endmodule

// =============================================================================
// Binds
// =============================================================================

bind vz_top vz_cov_top u_cov_top (
  .clk_i      (clk_i),
  .rst_ni     (rst_n),
  .cpl_fire_i (cpl_req.valid && cpl_req_ready),
  .cpl_word2_i(cpl_req.data[95:64])
);

bind vz_cmd vz_cov_cmd u_cov_cmd (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .cpl_fire_i (cpl_req_o.valid && cpl_req_ready_i),
  .cpl_word2_i(cpl_req_o.data[95:64]),
  .jobs_used_i(jobs_used)
);

bind vz_integrity_log vz_cov_fault_log u_cov_fault_log (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .drop_i (num_keep != num_valid),
  .burst_i(num_keep > 2'd1)
);

bind vz_load vz_cov_load_step u_cov_load_step (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .valid_i(step_valid_i),
  .ready_i(step_ready_o),
  .word2_i(step_cmd_i.rec[2])
);

bind vz_store vz_cov_store_step u_cov_store_step (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .valid_i(step_valid_i),
  .ready_i(step_ready_o),
  .word2_i(step_cmd_i.rec[2])
);

bind vz_ntt vz_cov_ntt_step u_cov_ntt_step (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .valid_i(step_valid_i),
  .ready_i(step_ready_o),
  .log_n_i(step_cmd_i.log_n)
);

bind vz_load_port vz_cov_load_port u_cov_load_port (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .head_load_i(head_load),
  .head_desc_i(arq_head.desc),
  .head_job_i (arq_head.job),
  .ar_valid_i (ar_valid_o),
  .ar_ready_i (ar_ready_i),
  .abort_i    (abort_i)
);

bind vz_store_port vz_cov_store_port u_cov_store_port (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .aw_valid_i(aw_valid_o),
  .aw_ready_i(aw_ready_i),
  .aw_cpl_i  (aw_kind_q == KindCpl),
  .aw_job_i  (aw_job_q),
  .abort_i   (abort_i)
);

bind tb_vz_top vz_cov_tb_top u_cov_tb_top (
  .clk_i     (clk),
  .rst_ni    (rst_n),
  .in_reset_i(in_reset),
  .psel_i    (apb_req.psel)
);

bind vz_vmu vz_cov_vmu_step u_cov_vmu_step (
  .clk_i   (clk_i),
  .rst_ni  (rst_ni),
  .valid_i (step_valid_i),
  .ready_i (step_ready_o),
  .opcode_i(step_cmd_i.rec[0][7:0])
);

bind vz_aut vz_cov_aut_step u_cov_aut_step (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .valid_i(step_valid_i),
  .ready_i(step_ready_o)
);

bind vz_bcu vz_cov_bcu_step u_cov_bcu_step (
  .clk_i   (clk_i),
  .rst_ni  (rst_ni),
  .valid_i (step_valid_i),
  .ready_i (step_ready_o),
  .opcode_i(step_cmd_i.rec[0][7:0])
);

bind vz_vmu_issue vz_cov_vmu_key u_cov_vmu_key (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .unlanded_i(primed_q && pend_q[ptr_q] && !ctx_dead_i[ptr_q] && key_read && key_open_i &&
              (key_landed_i <= key_burst_q))
);

bind vz_load_key vz_cov_load_key u_cov_load_key (
  .clk_i   (clk_i),
  .rst_ni  (rst_ni),
  .refill_i(issue_data && (issued_q >= KeyPtrW'(ring_q)))
);

bind vz_load vz_cov_load_ctx u_cov_load_ctx (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .ctx_idle_i(ctx_idle)
);

bind vz_load_key vz_cov_load_key_window u_cov_load_key_window (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .held_i(active && (cur_limb_q < req_q.limbs) && (cur_limb_q < open_ptr_q) && !at_trailer &&
          (issued_q >= limit_q))
);

bind vz_load_const vz_cov_load_const u_cov_load_const (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .valid_i({const_req_i[1].valid, const_req_i[0].valid}),
  .ready_i(const_req_ready_o)
);

bind vz_store_issue vz_cov_store_issue u_cov_store_issue (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .want_i    (act_valid_i && cand_valid_i && !stop && (cand_i.kind != KindTrailer)),
  .first_i   (cand_i.first),
  .older_i   (older_i),
  .ent_free_i(ent_free_i)
);

bind vz_bcu_ctrl vz_cov_bcu_const u_cov_bcu_const (
  .clk_i   (clk_i),
  .rst_ni  (rst_ni),
  .landed_i(const_beat_i.done && owner_match && !landed_q)
);

bind vz_aut vz_cov_aut_err u_cov_aut_err (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .valid_i(err_event_o.valid),
  .cause_i(err_event_o.cause)
);

bind vz_bcu vz_cov_bcu_err u_cov_bcu_err (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .valid_i(err_event_o.valid),
  .cause_i(err_event_o.cause)
);

bind vz_spad vz_cov_spad_arb u_cov_spad_arb (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);

bind vz_store_steps vz_cov_store_steps #(
  .NumRec (NumRec),
  .NumJobs(NumJobs),
  .JobW   (JobW)
) u_cov_store_steps (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .valid_i  (valid_q),
  .ready_i  (ready_q),
  .wait_i   (wait_q),
  .serving_i(serving_q),
  .job_i    (job_q),
  .stale_i  (stale_i),
  .room_i   (room_q),
  .serve_i  (srv_go)
);
