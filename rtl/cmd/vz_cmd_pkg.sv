// =============================================================================
// vz_cmd_pkg.sv : command processor internal types
// =============================================================================

package vz_cmd_pkg;

  import vz_pkg::*;

  // field names follow vz_pkg, where queue is the customary name
  /* verilator lint_off SYMRSVDWORD */

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned NumRules   = 21;
  localparam int unsigned RuleW      = 8;
  localparam int unsigned BeatW      = 4;
  localparam int unsigned ExecW      = 3;
  localparam int unsigned JobCntW    = JobW + 1;
  localparam int unsigned PageCntW   = PageW + 1;
  localparam int unsigned RetryW     = 4;
  localparam int unsigned NumLogN    = LogNMax - LogNMin + 1;
  localparam int unsigned SbDepth    = NumJobs * BurstBeats;
  localparam int unsigned SbAddrW    = JobW + BeatW;
  localparam int unsigned CauseW     = 8;
  localparam int unsigned SizeLogW   = 4;
  // verilog_format: on

  // modulus table register fields
  // verilog_format: off
  localparam logic [1:0] ModFieldQ    = 2'd0;
  localparam logic [1:0] ModFieldMuLo = 2'd1;
  localparam logic [1:0] ModFieldMuHi = 2'd2;
  localparam logic [1:0] ModFieldCfg  = 2'd3;
  // verilog_format: on

  // ===========================================================================
  // Job table entry states
  // ===========================================================================

  typedef enum logic [3:0] {
    JobFree    = 4'd0,
    JobFetch   = 4'd1,
    JobStuck   = 4'd2,
    JobAdmit   = 4'd3,
    JobRun     = 4'd4,
    JobClose   = 4'd5,
    JobAbort   = 4'd6,
    JobDone    = 4'd7,
    JobRetired = 4'd8
  } job_state_e;

  // ===========================================================================
  // Job and step information
  // ===========================================================================

  // dispatch view of one step record
  typedef struct packed {
    logic [ExecW-1:0] unit;
    logic             has_producer;
    logic [StepW-1:0] producer;
    logic             sync_whole;
    logic             barrier;
    logic [LimbW-1:0] limb_count;
  } step_info_t;

  // header fields kept per job
  typedef struct packed {
    logic [WordW-1:0]    job_tag;
    logic [LogNW-1:0]    log_n;
    logic [StepW-1:0]    step_count;
    logic                wait_prev;
    logic [SlotW-1:0]    region_slots;
    logic [PageCntW-1:0] pages;
    logic [WordW-1:0]    wdog_budget;
    logic [AxiAddrW-1:0] window_base;
    logic [WordW-1:0]    window_len_kib;
  } job_hdr_t;

  // fields of a completion record kept per job
  typedef struct packed {
    logic [WordW-1:0]    job_tag;
    logic [RingPtrW-1:0] ring_index;
    logic [QueueW-1:0]   queue;
    logic [3:0]          status;
    logic [3:0]          attempts;
    logic [CauseW-1:0]   cause;
    logic [RuleW-1:0]    rule;
    logic [3:0]          unit;
    logic [StepW-1:0]    step;
    logic [LimbW-1:0]    limb;
    logic [63:0]         detail;
  } cpl_info_t;

  // ===========================================================================
  // Queue registers
  // ===========================================================================

  typedef struct packed {
    logic                    enable;
    logic                    stopped;
    logic [CauseW-1:0]       stop_cause;
    logic [AxiAddrW-1:10]    dr_base;
    logic [SizeLogW-1:0]     dr_size_log;
    logic [RingPtrW-1:0]     dr_head;
    logic [RingPtrW-1:0]     dr_tail;
    logic [RingPtrW-1:0]     fetch_ptr;
    logic [AxiAddrW-1:6]     cr_base;
    logic [SizeLogW-1:0]     cr_size_log;
    logic [RingPtrW-1:0]     cr_head;
    logic [RingPtrW-1:0]     cr_tail;
  } queue_regs_t;

  // ===========================================================================
  // Events between the command processor blocks
  // ===========================================================================

  typedef struct packed {
    logic            valid;
    logic [JobW-1:0] job;
  } job_ev_t;

  // entry taken by a new descriptor fetch
  typedef struct packed {
    logic                valid;
    logic [JobW-1:0]     job;
    logic [QueueW-1:0]   queue;
    logic [RingPtrW-1:0] ring;
  } fetch_alloc_t;

  // descriptor fetched with a good checksum
  typedef struct packed {
    logic             valid;
    logic [JobW-1:0]  job;
    logic [RuleW-1:0] rule;
    job_hdr_t         hdr;
  } fetch_done_t;

  typedef struct packed {
    logic             valid;
    logic [JobW-1:0]  job;
    logic [StepW-1:0] step;
    step_info_t       info;
  } step_info_wr_t;

  typedef struct packed {
    logic              valid;
    logic [QueueW-1:0] queue;
    logic [CauseW-1:0] cause;
  } queue_stop_t;

  typedef struct packed {
    logic             valid;
    logic [JobW-1:0]  job;
    logic [PageW-1:0] base;
  } admit_t;

  typedef struct packed {
    logic              valid;
    logic [QueueW-1:0] queue;
    logic [JobW-1:0]   job;
    logic              failed;
  } retire_t;

  typedef struct packed {
    logic               valid;
    logic [ModIdxW-1:0] index;
    logic [1:0]         field;
    logic [WordW-1:0]   data;
  } mod_wr_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // execution unit of an opcode, valid clear for unknown codes
  function automatic logic [ExecW:0] vz_op_unit(input logic [7:0] op);
    case (op)
      OpLoad:                     return {1'b1, ExecW'(ExecLoad)};
      OpStore:                    return {1'b1, ExecW'(ExecStore)};
      OpNttFwd, OpNttInv:         return {1'b1, ExecW'(ExecNtt)};
      OpVmuAdd, OpVmuSub, OpVmuMul,
      OpVmuMulC, OpVmuMac,
      OpVmuMacKey:                return {1'b1, ExecW'(ExecVmu)};
      OpAut:                      return {1'b1, ExecW'(ExecAut)};
      OpBcuExt, OpBcuRescale,
      OpBcuLinComb:               return {1'b1, ExecW'(ExecBcu)};
      default:                    return '0;
    endcase
  endfunction

  /* verilator lint_on SYMRSVDWORD */

endpackage
