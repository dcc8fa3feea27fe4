// =============================================================================
// vz_load_pkg.sv : load engine sizes and internal structs
// =============================================================================

package vz_load_pkg;
  import vz_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // streams: LOAD contexts, key and constant contexts, descriptor fetches
  // verilog_format: off
  localparam int unsigned NumCtx      = 4;
  localparam int unsigned CtxW        = 2;
  localparam int unsigned KeyStream   = NumCtx;
  localparam int unsigned ConstStream = NumCtx + 1;
  localparam int unsigned DescStream  = NumCtx + 2;
  localparam int unsigned NumStreams  = NumCtx + 3;
  localparam int unsigned NumErrCtx   = NumCtx + 2;
  localparam int unsigned StreamW     = 3;

  // limbs in flight per context
  localparam int unsigned LimbWin    = 4;
  localparam int unsigned WinW       = 2;
  localparam int unsigned NumEntries = NumCtx * LimbWin;
  localparam int unsigned EntryW     = CtxW + WinW;

  // trackers, one per AXI ID
  localparam int unsigned NumTrk     = 64;
  localparam int unsigned TrkW       = AxiIdW;

  // positions inside a limb
  localparam int unsigned BurstIdxW  = 8;
  localparam int unsigned CursorW    = BurstIdxW + 1;
  localparam int unsigned BeatIdxW   = 4;
  localparam int unsigned PosW       = BurstIdxW + BeatIdxW;
  localparam int unsigned LimbBeatW  = 13;
  localparam int unsigned BlkW       = RelAddrW - 8;
  localparam int unsigned BeatAddrW  = AxiAddrW - 6;

  // address quads: memory in KiB with headroom against wrap, region in blocks
  localparam int unsigned MemAguW    = AxiAddrW + 2;
  localparam int unsigned RegAguW    = 42;
  localparam int unsigned RegWordsW  = 24;

  // checksum arithmetic
  localparam int unsigned AccW       = 64;
  localparam int unsigned BeatSumW   = WordW + 4;
  localparam int unsigned BeatWsumW  = WordW + 8;
  localparam int unsigned ContribW   = 53;
  localparam int unsigned MuW        = WordW + 1;
  localparam int unsigned KW         = 6;

  // scratchpad write groups of 16 banks
  localparam int unsigned NumGroups  = NumBanks / BeatWords;
  localparam int unsigned GroupW     = 3;

  // skid buffer per port, and beats queued per scratchpad group
  localparam int unsigned SkidDepth  = 8;
  localparam int unsigned SkidCntW   = $clog2(SkidDepth + 1);
  localparam int unsigned GroupDepth = 2;

  // trackers each port keeps for the descriptor and constant contexts
  localparam int unsigned TrkReserve  = 2;
  localparam int unsigned TrkFreeW    = TrkW + 1;

  // AR queue per port, deep enough for every burst in the address pipeline
  localparam int unsigned ArqDepth    = 4;
  localparam int unsigned ArqCntW     = $clog2(ArqDepth + 1);

  // key stream: landing slots, bursts per port from selection to last beat
  // (alone on the port, and beside another stream), key limbs open at once
  localparam int unsigned KeySlots    = 256;
  localparam int unsigned KeySlotW    = 8;
  localparam int unsigned KeyPortWin  = 24;
  localparam int unsigned KeyShareWin = 8;
  localparam int unsigned KeyPortCntW = 5;
  localparam int unsigned KeyLimbWin  = 4;
  localparam int unsigned KeyLimbW    = 2;
  localparam int unsigned KeyBurstW   = 13;
  localparam int unsigned KeyPosW     = KeyBurstW + BeatIdxW;
  localparam int unsigned KeyContribW = KeyPosW + BeatIdxW + BeatSumW + 1;
  localparam int unsigned KeyAccW     = 80;
  localparam int unsigned KeyIncW     = 3;

  // constant beats wait per port, one burst each, for the single consumer
  // output
  localparam int unsigned ConstBufW   = BeatIdxW;

  // scratchpad write tag: LOAD limb entry, or key flag and landing slot
  localparam int unsigned WrTagW      = KeySlotW + 1;

  localparam logic [2:0]  AxiSize64  = 3'd6;
  localparam logic [1:0]  AxiIncr    = 2'b01;
  // verilog_format: on

  // ===========================================================================
  // Structs
  // ===========================================================================

  typedef enum logic [1:0] {
    KindData    = 2'd0,
    KindTrailer = 2'd1,
    KindDesc    = 2'd2
  } kind_e;

  // decoded LOAD step
  typedef struct packed {
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [StepW-1:0]    step;
    logic [QueueW-1:0]   queue_index;
    logic [LogNW-1:0]    log_n;
    logic [PageW-1:0]    page;
    logic [SlotW-1:0]    region_slots;
    logic [LimbW-1:0]    limb_count;
    logic [ModIdxW-1:0]  first_mod;
    logic                has_producer;
    logic                sync_whole;
    logic [StepW-1:0]    producer;
    logic                granule;
    agu_mode_e           mem_mode;
    logic [4:0]          mem_rc_bits;
    logic [AxiAddrW-1:0] mem_base;
    logic [WordW-1:0]    mem_index;
    logic [WordW-1:0]    mem_incr;
    logic [WordW-1:0]    mem_mod_len;
    agu_mode_e           reg_mode;
    logic [4:0]          reg_rc_bits;
    logic [WordW-1:0]    reg_base;
    logic [WordW-1:0]    reg_index;
    logic [WordW-1:0]    reg_incr;
    logic [WordW-1:0]    reg_mod_len;
    logic [AxiAddrW-1:0] extent_base;
    logic [WordW-1:0]    extent_len_kib;
  } load_step_t;

  // burst offered by a stream to the address pipeline
  typedef struct packed {
    kind_e                 kind;
    logic [LimbW-1:0]      limb;
    logic [BurstIdxW-1:0]  burst;
    logic [CursorW-1:0]    offset;
    logic [MemAguW-1:0]    mem_base;
    logic [RegAguW-1:0]    reg_base;
    logic [RegWordsW-1:0]  granule_words;
    logic [RegWordsW-1:0]  region_words;
    logic [MemAguW-1:0]    extent_lo;
    logic [MemAguW-1:0]    extent_hi;
    logic [JobW-1:0]       job;
    logic [AttemptW-1:0]   attempt;
    logic [PageW-1:0]      page;
    logic [FetchSlotW-1:0] slot;
  } load_breq_t;

  // tracker contents, written when the AR is queued; the burst address is
  // kept in a table of its own so both tables stay below 4,096 bits
  typedef struct packed {
    kind_e                 kind;
    logic [StreamW-1:0]    stream;
    logic [LimbW-1:0]      limb;
    logic [JobW-1:0]       job;
    logic [AttemptW-1:0]   attempt;
    logic [BurstIdxW-1:0]  burst;
    logic [BlkW-1:0]       blk;
    logic [PageW-1:0]      page;
    logic [FetchSlotW-1:0] slot;
  } load_trk_t;

  // beat waiting for the scratchpad or the descriptor port
  typedef struct packed {
    logic                  desc;
    logic [GroupW-1:0]     group;
    logic [SpadRowW-1:0]   row;
    logic [WrTagW-1:0]     entry;
    logic [FetchSlotW-1:0] slot;
    logic [BeatIdxW-1:0]   beat;
    logic                  err;
    logic [AxiDataW-1:0]   data;
  } load_beat_t;

  // data beat into the checksum pipeline
  typedef struct packed {
    logic                valid;
    logic [EntryW-1:0]   entry;
    logic [PosW-1:0]     pos;
    logic [AxiDataW-1:0] data;
  } load_sum_in_t;

  typedef struct packed {
    logic                valid;
    logic [EntryW-1:0]   entry;
    logic [ContribW-1:0] value;
  } load_contrib_t;

  typedef struct packed {
    logic              valid;
    logic [EntryW-1:0] entry;
    logic              bad;
  } load_range_t;

  typedef struct packed {
    logic               valid;
    logic [EntryW-1:0]  entry;
    logic [WordW-1:0]   checksum;
    logic [ModIdxW-1:0] mod_index;
    logic [LogNW-1:0]   log_n;
  } load_trl_t;

  // key or constant beat as accepted by a port
  typedef struct packed {
    logic                 valid;
    logic [StreamW-1:0]   stream;
    kind_e                kind;
    logic [LimbW-1:0]     limb;
    logic [BurstIdxW-1:0] burst;
    logic [BeatIdxW-1:0]  beat;
    logic                 err;
    logic [AxiDataW-1:0]  data;
  } load_side_t;

  // key beat into its checksum pipeline
  typedef struct packed {
    logic                valid;
    logic [KeyLimbW-1:0] entry;
    logic [KeyPosW-1:0]  pos;
    logic [AxiDataW-1:0] data;
  } key_sum_in_t;

  typedef struct packed {
    logic                valid;
    logic [KeyLimbW-1:0] entry;
    logic                bad;
  } key_range_t;

  typedef struct packed {
    logic                   valid;
    logic [KeyLimbW-1:0]    entry;
    logic [KeyContribW-1:0] value;
  } key_contrib_t;

  // open key limb: modulus and trailer fields
  typedef struct packed {
    logic [LimbW-1:0]   limb;
    logic [ModIdxW-1:0] mod_index;
    logic [WordW-1:0]   q;
    logic [WordW:0]     mu;
    logic [5:0]         k;
    logic [WordW-1:0]   trl_checksum;
    logic [ModIdxW-1:0] trl_mod_index;
    logic [LogNW-1:0]   trl_log_n;
  } key_win_t;

  // tags of the work a stream belongs to
  typedef struct packed {
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [StepW-1:0]    step;
    logic [QueueW-1:0]   queue_index;
  } load_tag_t;

  // error of one stream
  typedef struct packed {
    logic                valid;
    logic [StreamW-1:0]  stream;
    logic [AttemptW-1:0] attempt;
    logic [7:0]          cause;
    logic [LimbW-1:0]    limb;
    logic [63:0]         detail;
  } load_err_t;

endpackage
