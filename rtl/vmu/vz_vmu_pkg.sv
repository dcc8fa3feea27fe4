// =============================================================================
// vz_vmu_pkg.sv : vector unit geometry, timing, types and helpers
// =============================================================================

package vz_vmu_pkg;
  import vz_pkg::*;

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned Lanes = 128;
  localparam int unsigned RowShift = 7;
  localparam int unsigned RowW = LogNMax - RowShift;
  localparam int unsigned RelRowW = RelAddrW - RowShift;
  localparam int unsigned SwapW = 2;
  localparam int unsigned HalfBit = BankW - 1;
  localparam int unsigned RingW = LogNMax - 8 + SlotW;

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  localparam int unsigned NumCtx = 4;
  localparam int unsigned CtxW = 2;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned PhaseW = 2;
  localparam int unsigned InflightW = 5;

  // constant store: 2*LIMB_COUNT words in the first beats of the block
  localparam int unsigned ConstRows = 2 * MaxLimbs / BeatWords;
  localparam int unsigned ConstRowW = $clog2(ConstRows);
  localparam int unsigned ConstBeatBits = BeatWords * WordW;

  // ===========================================================================
  // Pipeline timing, in cycles after the read grant
  // ===========================================================================

  localparam int unsigned MulStages = 7;
  localparam int unsigned AlignAt = SpadRdLatency + 1;
  localparam int unsigned InAt = AlignAt + 1;
  localparam int unsigned PreAt = InAt + 1;
  localparam int unsigned MulAt = PreAt + MulStages;
  localparam int unsigned SumAt = MulAt + 1;
  localparam int unsigned PoisonAt = SpadRdLatency + 1;
  localparam int unsigned PreErrAt = PreAt + 2;
  localparam int unsigned MulErrAt = MulAt + 1;
  localparam int unsigned AccErrAt = SumAt + 2;
  localparam int unsigned LastAt = AccErrAt;

  // result buffer, sized above the read-to-push loop
  localparam int unsigned OutDepth = 24;
  localparam int unsigned OutCap = OutDepth + 2;
  localparam int unsigned OutCntW = $clog2(OutCap + 1);
  localparam int unsigned BacklogRows = 4;

  // cycles from a limb's last write to its decision, covering the write check
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned SettleW = 3;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [2:0] {
    VAdd    = 3'd0,
    VSub    = 3'd1,
    VMul    = 3'd2,
    VMulC   = 3'd3,
    VMac    = 3'd4,
    VMacKey = 3'd5
  } vop_e;

  typedef enum logic [1:0] {
    LaneAdd  = 2'd0,
    LaneSub  = 2'd1,
    LaneMul  = 2'd2,
    LaneMulC = 2'd3
  } lane_op_e;

  typedef enum logic [2:0] {
    SrcPrep  = 3'd0,
    SrcRead  = 3'd1,
    SrcPre   = 3'd2,
    SrcMul   = 3'd3,
    SrcAcc   = 3'd4,
    SrcWrite = 3'd5
  } err_src_e;

  localparam int unsigned NumSources = 6;

  // word with its residue modulo 127
  typedef struct packed {
    logic [WordW-1:0] value;
    logic [ResW-1:0]  res;
  } rword_t;

  // modulus with its Barrett constants
  typedef struct packed {
    logic [WordW-1:0] q;
    logic [WordW:0]   mu;
    logic [5:0]       k;
    logic [ResW-1:0]  res_q;
  } modulus_t;

  // job fields shared by a step and its limbs
  typedef struct packed {
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [StepW-1:0]    step;
    logic [QueueW-1:0]   queue_index;
  } owner_t;

  // one limb in flight; rows are region-relative row indices
  typedef struct packed {
    owner_t             owner;
    logic [LimbW-1:0]   limb;
    logic [ModIdxW-1:0] mod_index;
    vop_e               op;
    logic [TermW-1:0]   last_term;
    logic [RowW-1:0]    last_row;
    logic [PageW-1:0]   region;
    logic [RelRowW-1:0] row_a;
    logic [RelRowW-1:0] row_b;
    logic [RelRowW-1:0] row_out;
    logic [RelRowW-1:0] row_out2;
    logic [RelRowW-1:0] stride;
    logic [RelRowW-1:0] key_base;
    logic [RingW-1:0]   ring_last;
    logic               first_limb;
    modulus_t           modulus;
    rword_t             c;
    logic [WordW-1:0]   c_pre;
  } ctx_t;

  // one row read and what the lanes do with it
  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic                fire;
    lane_op_e            lane_op;
    logic                first;
    logic                half;
    logic                push;
    logic                full;
    logic                free_burst;
    logic [SwapW-1:0]    swap;
    logic [SpadRowW-1:0] dest_row;
    logic [SwapW-1:0]    dest_swap;
    logic [RowW-1:0]     row;
  } rd_tag_t;

  typedef struct packed {
    logic            valid;
    logic [CtxW-1:0] ctx;
    logic [7:0]      cause;
    logic [63:0]     detail;
  } ctx_err_t;

  // step fields that the constant and key requests carry
  typedef struct packed {
    owner_t              owner;
    vop_e                op;
    logic [LogNW-1:0]    log_n;
    logic [PageW-1:0]    region;
    logic [SlotW-1:0]    region_slots;
    logic [AxiAddrW-1:0] src_addr;
    logic [LimbW-1:0]    limbs;
    logic [TermW-1:0]    terms;
    logic [ModIdxW-1:0]  first_mod;
    logic [SlotW-1:0]    key_slot;
    logic [SlotW-1:0]    key_slots;
  } step_info_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // the queue follows from the job
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_owner(input owner_t a, input owner_t b);
    return (a.job == b.job) && (a.attempt == b.attempt) && (a.step == b.step);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // quarter swap of an aligned row, the skew parities of its address bits
  // from 7 up: bank = word ^ {swap, 00000}
  function automatic logic [SwapW-1:0] row_swap(input logic [RelRowW-1:0] row);
    logic odd_par;
    logic even_par;
    odd_par  = 1'b0;
    even_par = 1'b0;
    for (int b = 0; b < RelRowW; b++) begin
      if (b % 2 == 0) odd_par ^= row[b];
      else even_par ^= row[b];
    end
    return {odd_par, even_par};
  endfunction

  function automatic logic [SpadRowW-1:0] phys_row(input logic [PageW-1:0] region,
                                                   input logic [RelRowW-1:0] row);
    return vz_spad_row(region, {row, RowShift'(0)});
  endfunction

  function automatic logic [BankW-1:0] swapped(input logic [BankW-1:0] index,
                                               input logic [SwapW-1:0] swap);
    return index ^ {swap, (BankW - SwapW)'(0)};
  endfunction

  // ===========================================================================
  // Modular add and subtract with residue prediction
  // ===========================================================================

  function automatic rword_t mod_add(input rword_t x, input rword_t y, input logic [WordW-1:0] q,
                                     input logic [ResW-1:0] res_q);
    logic   [WordW+1:0] red;
    rword_t             r;
    red   = {2'b0, x.value} + {2'b0, y.value} - {2'b0, q};
    r.res = vz_res_add(x.res, y.res);
    if (!red[WordW+1]) begin
      r.value = red[WordW-1:0];
      r.res   = vz_res_sub(r.res, res_q);
    end else begin
      r.value = x.value + y.value;
    end
    return r;
  endfunction

  function automatic rword_t mod_sub(input rword_t x, input rword_t y, input logic [WordW-1:0] q,
                                     input logic [ResW-1:0] res_q);
    logic   [WordW:0] diff;
    rword_t           r;
    diff  = {1'b0, x.value} - {1'b0, y.value};
    r.res = vz_res_sub(x.res, y.res);
    if (diff[WordW]) begin
      r.value = x.value - y.value + q;
      r.res   = vz_res_add(r.res, res_q);
    end else begin
      r.value = diff[WordW-1:0];
    end
    return r;
  endfunction

endpackage
