// =============================================================================
// vz_ntt_pkg.sv : NTT unit geometry, timing, types and helpers
// =============================================================================

package vz_ntt_pkg;
  import vz_pkg::*;

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned Lanes = 64;
  localparam int unsigned Bflys = Lanes / 2;
  localparam int unsigned Quarters = 4;
  localparam int unsigned QuarterW = 2;
  localparam int unsigned QuarterSize = NumBanks / Quarters;
  localparam int unsigned OffsetW = BankW - QuarterW;

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  localparam int unsigned NumCtx = 2;
  localparam int unsigned CtxW = 1;
  localparam int unsigned PassW = 3;
  localparam int unsigned BeatW = LogNMax - 6;
  localparam int unsigned BeatCntW = BeatW + PassW + 1;
  localparam int unsigned StageW = 4;
  localparam int unsigned QueueDepth = 2;

  // per-limb table: h or g, then the three product tables
  localparam int unsigned NumRoots = 16;
  localparam int unsigned FieldW = 5;
  localparam int unsigned FieldSize = 1 << FieldW;
  localparam int unsigned TabRoot = 0;
  localparam int unsigned TabP0 = TabRoot + NumRoots;
  localparam int unsigned TabP1 = TabP0 + FieldSize;
  localparam int unsigned TabP2 = TabP1 + FieldSize;
  localparam int unsigned TabWords = TabP2 + FieldSize;
  localparam int unsigned TabAddrW = 7;
  localparam int unsigned SeedInvOff = SeedWords / 2;
  localparam int unsigned GroupW = 3 * FieldW;

  // ===========================================================================
  // Pipeline timing, in cycles after the read grant
  // ===========================================================================

  localparam int unsigned MulStages = 7;
  localparam int unsigned PreStages = 2;
  localparam int unsigned ColLat = PreStages + MulStages + 1;
  localparam int unsigned TwLead = 1 + MulStages - PreStages;
  localparam int unsigned RdStages = 3;
  localparam int unsigned Col1At = SpadRdLatency + RdStages;
  localparam int unsigned Col2At = Col1At + ColLat;
  localparam int unsigned PushAt = Col2At + ColLat;
  localparam int unsigned Tw1At = Col1At - TwLead;
  localparam int unsigned Tw2At = Col2At - TwLead;
  localparam int unsigned PoisonAt = SpadRdLatency + 2;
  localparam int unsigned LastAt = PushAt + 1;

  // output buffer, sized above the read-to-write loop
  localparam int unsigned OutDepth = 48;
  localparam int unsigned OutCap = OutDepth + 2;
  localparam int unsigned OutCntW = $clog2(OutCap + 1);

  // base generator
  localparam int unsigned BaseDepth = 20;
  localparam int unsigned BaseLat = 1 + 2 * MulStages;
  localparam int unsigned BaseCntW = $clog2(BaseDepth + 1);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [1:0] {
    PatQuad = 2'd0,
    PatRow  = 2'd1,
    PatHalf = 2'd2
  } pattern_e;

  typedef enum logic [1:0] {
    BfFwd  = 2'd0,
    BfInv  = 2'd1,
    BfPass = 2'd2
  } bf_op_e;

  typedef enum logic [2:0] {
    SrcPrep  = 3'd0,
    SrcBase  = 3'd1,
    SrcRead  = 3'd2,
    SrcCol1  = 3'd3,
    SrcCol2  = 3'd4,
    SrcWrite = 3'd5,
    SrcSum   = 3'd6
  } err_src_e;

  localparam int unsigned NumSources = 7;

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

  // one read beat of 64 words
  typedef struct packed {
    logic [CtxW-1:0]   ctx;
    logic [PassW-1:0]  pass;
    logic [BeatW-1:0]  beat;
    logic              inv;
    logic              single;
    logic              first;
    logic              last;
    logic [StageW-1:0] stage_x;
    logic [StageW-1:0] stage_y;
  } beat_t;

  typedef struct packed {
    logic [SlotW-1:0] slot_in;
    logic [SlotW-1:0] slot_out;
    logic [SlotW-1:0] slot_tmp;
    logic [SlotW-1:0] slot_tmp2;
  } slots_t;

  // one limb in flight
  typedef struct packed {
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [StepW-1:0]    step;
    logic [QueueW-1:0]   queue_index;
    logic [LimbW-1:0]    limb;
    logic [ModIdxW-1:0]  mod_index;
    logic                inv;
    logic [LogNW-1:0]    log_n;
    logic [PageW-1:0]    region;
    slots_t              slots;
    modulus_t            modulus;
  } ctx_t;

  typedef struct packed {
    logic            valid;
    logic [CtxW-1:0] ctx;
    logic [7:0]      cause;
    logic [63:0]     detail;
  } ctx_err_t;

  // base generator output, one per beat
  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    logic [PassW-1:0] pass;
    logic [BeatW-1:0] beat;
    logic             err;
    rword_t           base_x;
    rword_t           base_y;
  } base_t;

  // ===========================================================================
  // Pass structure
  // ===========================================================================

  function automatic logic [PassW:0] num_passes(input logic [LogNW-1:0] log_n);
    return (PassW + 1)'((log_n + 1'b1) >> 1);
  endfunction

  function automatic logic odd_passes(input logic [LogNW-1:0] log_n);
    return ((log_n + 1'b1) & LogNW'(2)) != '0;
  endfunction

  // an odd log N runs its single-stage pass first forward and last inverse
  function automatic logic is_single(input logic [LogNW-1:0] log_n, input logic [PassW-1:0] pass,
                                     input logic inv);
    logic [PassW:0] last_pass;
    last_pass = num_passes(log_n) - 1'b1;
    return log_n[0] && (inv ? ({1'b0, pass} == last_pass) : (pass == '0));
  endfunction

  // forward-order pass index
  function automatic logic [PassW-1:0] fwd_pass(input logic [LogNW-1:0] log_n,
                                                input logic [PassW-1:0] pass, input logic inv);
    logic [PassW:0] last_pass;
    last_pass = num_passes(log_n) - 1'b1;
    return inv ? PassW'(last_pass - {1'b0, pass}) : pass;
  endfunction

  // first stage of a two-stage pass, the stage of a single pass
  function automatic logic [StageW-1:0] stage_x(input logic [LogNW-1:0] log_n,
                                                input logic [PassW-1:0] pass, input logic inv);
    logic [StageW:0] doubled;
    doubled = (StageW + 1)'({fwd_pass(log_n, pass, inv), 1'b0});
    return is_single(log_n, pass, inv) ? '0 : StageW'(doubled - (StageW + 1)'(log_n[0]));
  endfunction

  function automatic logic [StageW-1:0] stage_y(input logic [LogNW-1:0] log_n,
                                                input logic [PassW-1:0] pass, input logic inv);
    return is_single(log_n, pass, inv) ? '0 : stage_x(log_n, pass, inv) + 1'b1;
  endfunction

  function automatic pattern_e rd_pattern(input logic single, input logic inv);
    if (inv) return PatRow;
    return single ? PatHalf : PatQuad;
  endfunction

  function automatic pattern_e wr_pattern(input logic single, input logic inv);
    if (!inv) return PatRow;
    return single ? PatHalf : PatQuad;
  endfunction

  // slot written by a pass; the last pass always lands in SLOT_OUT
  function automatic logic [SlotW-1:0] dest_slot(input slots_t slots, input logic [LogNW-1:0] log_n,
                                                 input logic [PassW-1:0] pass);
    logic odd;
    odd = odd_passes(log_n);
    if (odd && (slots.slot_out == slots.slot_in) && (pass == '0)) begin
      return slots.slot_tmp2;
    end
    // passes an odd number away from the last one write SLOT_TMP
    return (odd == pass[0]) ? slots.slot_tmp : slots.slot_out;
  endfunction

  function automatic logic [SlotW-1:0] src_slot(input slots_t slots, input logic [LogNW-1:0] log_n,
                                                input logic [PassW-1:0] pass);
    return (pass == '0) ? slots.slot_in : dest_slot(slots, log_n, pass - 1'b1);
  endfunction

  // writes of the previous pass that a read beat depends on
  function automatic logic [BeatW:0] pass_need(input logic [LogNW-1:0] log_n,
                                               input logic [BeatW-1:0] beat, input logic inv);
    logic [BeatW:0] beats;
    logic [BeatW:0] quarter_mask;
    beats        = (BeatW + 1)'(1) << (log_n - LogNW'(6));
    quarter_mask = (beats >> 2) - 1'b1;
    if (inv) begin
      return (((BeatW + 1)'(beat) & quarter_mask) << 2) + (BeatW + 1)'(4);
    end
    return (beats >> 2) * 3 + (BeatW + 1)'(beat >> 2) + 1'b1;
  endfunction

  // ===========================================================================
  // Modular add, subtract and halve with residue prediction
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

  // x / 2 mod q; the residue of 2^-1 mod 127 is 64, a rotate right by one
  function automatic rword_t mod_half(input rword_t x, input logic [WordW-1:0] q,
                                      input logic [ResW-1:0] res_q);
    logic   [ResW-1:0] res_sum;
    rword_t            r;
    r.value = WordW'(({1'b0, x.value} + (x.value[0] ? {1'b0, q} : '0)) >> 1);
    res_sum = x.value[0] ? vz_res_add(x.res, res_q) : x.res;
    r.res   = {res_sum[0], res_sum[ResW-1:1]};
    return r;
  endfunction

endpackage
