// =============================================================================
// vz_pkg.sv : shared configuration, types and helper functions
// =============================================================================

package vz_pkg;

  // ===========================================================================
  // Fixed sizes
  // ===========================================================================

  // datapath words
  localparam int unsigned WordW        = 32;
  localparam int unsigned CheckW       = 7;
  localparam int unsigned CodeW        = WordW + CheckW;
  localparam int unsigned ResW         = 7;
  localparam int unsigned ResMod       = 127;

  // scratchpad
  localparam int unsigned NumBanks     = 128;
  localparam int unsigned BankW        = 7;
  localparam int unsigned SpadRowW     = 15;
  localparam int unsigned RelAddrW     = 22;
  localparam int unsigned PageRows     = 32;
  localparam int unsigned PageWords    = PageRows * NumBanks;
  localparam int unsigned PageW        = 10;
  localparam int unsigned SpadRdLatency = 3;
  localparam int unsigned SpadWrToRd   = 2;

  // jobs and queues
  localparam int unsigned NumQueues    = 16;
  localparam int unsigned QueueW       = 4;
  localparam int unsigned NumJobs      = 32;
  localparam int unsigned JobW         = 5;
  localparam int unsigned AttemptW     = 4;
  localparam int unsigned MaxSteps     = 15;
  localparam int unsigned StepW        = 4;
  localparam int unsigned MaxLimbs     = 64;
  localparam int unsigned LimbW        = 7;
  localparam int unsigned SlotW        = 8;
  localparam int unsigned RingPtrW     = 16;
  localparam int unsigned NumFetchSlots = 4;
  localparam int unsigned FetchSlotW   = 2;

  // moduli and transform sizes
  localparam int unsigned NumModuli    = 60;
  localparam int unsigned ModIdxW      = 6;
  localparam int unsigned LogNW        = 5;
  localparam int unsigned LogNMin      = 12;
  localparam int unsigned LogNMax      = 16;
  localparam int unsigned SeedWords    = 256;
  localparam int unsigned SeedAddrW    = 14;

  // vector, automorphism and basis conversion operands
  localparam int unsigned TermW        = 4;
  localparam int unsigned AutKW        = 17;
  localparam int unsigned SrcCountW    = 7;
  localparam int unsigned KeyPtrW      = 20;
  localparam int unsigned ConstWords   = 4096;
  localparam int unsigned ConstBursts  = ConstWords / 256;
  localparam int unsigned ConstBurstW  = 5;
  localparam int unsigned ConstBeatW   = 8;
  localparam int unsigned NumConstDst  = 2;
  localparam int unsigned ConstVmu     = 0;
  localparam int unsigned ConstBcu     = 1;

  // AXI4 managers
  localparam int unsigned AxiPorts     = 4;
  localparam int unsigned AxiAddrW     = 48;
  localparam int unsigned AxiDataW     = 512;
  localparam int unsigned AxiStrbW     = AxiDataW / 8;
  localparam int unsigned AxiIdW       = 6;
  localparam int unsigned BeatWords    = AxiDataW / WordW;
  localparam int unsigned BurstBeats   = 16;
  localparam int unsigned BurstWords   = BeatWords * BurstBeats;
  localparam logic [1:0]  AxiRespOkay  = 2'b00;
  localparam logic [1:0]  AxiRespSlvErr = 2'b10;
  localparam logic [1:0]  AxiRespDecErr = 2'b11;

  // transfer beats in the scratchpad: one 16-bank group each, bank bits 6:4
  localparam int unsigned SpadGroups   = NumBanks / BeatWords;
  localparam int unsigned SpadGroupW   = 3;
  localparam int unsigned SpadYieldAfter = 7;
  localparam int unsigned SpadYieldBeats = 8;
  localparam int unsigned SpadYieldTurns = 4;
  localparam int unsigned SpadShareW     = $clog2(SpadYieldBeats + SpadGroups + 1);

  // APB4 subordinate
  localparam int unsigned ApbAddrW     = 16;
  localparam int unsigned ApbDataW     = 32;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned SpadRows;
    int unsigned NumQueues;
    int unsigned NumJobs;
    int unsigned LogNMin;
    int unsigned LogNMax;
    int unsigned NumModuli;
    int unsigned NttButterflies;
    int unsigned VmuLanes;
    int unsigned BcuLanes;
    int unsigned AxiPorts;
    int unsigned AxiAddrWidth;
    int unsigned AxiDataWidth;
    int unsigned AxiIdWidth;
    int unsigned AxiMaxReads;
    int unsigned AxiMaxWrites;
    int unsigned MulStages;
    int unsigned ResidueMod;
  } vz_cfg_t;

  localparam vz_cfg_t VzDefaultCfg = '{
    SpadRows:       32768,
    NumQueues:      NumQueues,
    NumJobs:        NumJobs,
    LogNMin:        LogNMin,
    LogNMax:        LogNMax,
    NumModuli:      NumModuli,
    NttButterflies: 64,
    VmuLanes:       128,
    BcuLanes:       64,
    AxiPorts:       AxiPorts,
    AxiAddrWidth:   AxiAddrW,
    AxiDataWidth:   AxiDataW,
    AxiIdWidth:     AxiIdW,
    AxiMaxReads:    64,
    AxiMaxWrites:   64,
    MulStages:      7,
    ResidueMod:     ResMod
  };

  // reduced scratchpad (1 MiB) for simulation
  localparam vz_cfg_t VzSimCfg = '{
    SpadRows:       2048,
    NumQueues:      NumQueues,
    NumJobs:        NumJobs,
    LogNMin:        LogNMin,
    LogNMax:        LogNMax,
    NumModuli:      NumModuli,
    NttButterflies: 64,
    VmuLanes:       128,
    BcuLanes:       64,
    AxiPorts:       AxiPorts,
    AxiAddrWidth:   AxiAddrW,
    AxiDataWidth:   AxiDataW,
    AxiIdWidth:     AxiIdW,
    AxiMaxReads:    64,
    AxiMaxWrites:   64,
    MulStages:      7,
    ResidueMod:     ResMod
  };

  // ===========================================================================
  // Codes seen by software
  // ===========================================================================

  typedef enum logic [7:0] {
    OpNop       = 8'h00,
    OpLoad      = 8'h01,
    OpStore     = 8'h02,
    OpNttFwd    = 8'h10,
    OpNttInv    = 8'h11,
    OpVmuAdd    = 8'h20,
    OpVmuSub    = 8'h21,
    OpVmuMul    = 8'h22,
    OpVmuMulC   = 8'h23,
    OpVmuMac    = 8'h24,
    OpVmuMacKey = 8'h25,
    OpAut       = 8'h30,
    OpBcuExt    = 8'h40,
    OpBcuRescale = 8'h41,
    OpBcuLinComb = 8'h42
  } opcode_e;

  typedef enum logic [3:0] {
    StatusOk         = 4'd0,
    StatusInvalid    = 4'd1,
    StatusFault      = 4'd2,
    StatusDependency = 4'd3
  } status_e;

  typedef enum logic [7:0] {
    CauseNone          = 8'd0,
    CauseResidue       = 8'd1,
    CauseNttSum        = 8'd2,
    CauseAutSum        = 8'd3,
    CauseLoadChecksum  = 8'd4,
    CauseLoadRange     = 8'd5,
    CauseSpadDed       = 8'd6,
    CauseSeedDed       = 8'd7,
    CauseReadSlvErr    = 8'd8,
    CauseReadDecErr    = 8'd9,
    CauseWriteSlvErr   = 8'd10,
    CauseWriteDecErr   = 8'd11,
    CauseWindow        = 8'd12,
    CauseDescChecksum  = 8'd13,
    CauseWatchdog      = 8'd14,
    CauseRegion        = 8'd15,
    CauseDrainTimeout  = 8'd16,
    CauseLoadExtent    = 8'd17,
    CauseTrailer       = 8'd18,
    CauseScrubDed      = 8'd19,
    CauseModDed        = 8'd20,
    CauseCplWrite      = 8'd21,
    CauseDescRead      = 8'd22,
    CauseConstDed      = 8'd23
  } cause_e;

  typedef enum logic [3:0] {
    UnitNone  = 4'd0,
    UnitCmd   = 4'd1,
    UnitLoad  = 4'd2,
    UnitStore = 4'd3,
    UnitSpad  = 4'd4,
    UnitNtt   = 4'd5,
    UnitVmu   = 4'd6,
    UnitAut   = 4'd7,
    UnitBcu   = 4'd8,
    UnitInteg = 4'd9
  } unit_e;

  typedef enum logic [1:0] {
    ModeLinear  = 2'd0,
    ModeModulo  = 2'd1,
    ModeRevCarry = 2'd2
  } agu_mode_e;

  // ===========================================================================
  // Execution units behind the dispatcher
  // ===========================================================================

  localparam int unsigned NumExec  = 6;
  localparam int unsigned ExecLoad  = 0;
  localparam int unsigned ExecStore = 1;
  localparam int unsigned ExecNtt   = 2;
  localparam int unsigned ExecVmu   = 3;
  localparam int unsigned ExecAut   = 4;
  localparam int unsigned ExecBcu   = 5;

  // error sources into the integrity unit
  localparam int unsigned NumErrSrc = 9;
  localparam int unsigned ErrCmd    = 0;
  localparam int unsigned ErrLoad   = 1;
  localparam int unsigned ErrStore  = 2;
  localparam int unsigned ErrSpad   = 3;
  localparam int unsigned ErrNtt    = 4;
  localparam int unsigned ErrVmu    = 5;
  localparam int unsigned ErrAut    = 6;
  localparam int unsigned ErrBcu    = 7;
  localparam int unsigned ErrCpl    = 8;

  // sources that raise errors without a job
  localparam logic [NumErrSrc-1:0] ErrNoJobSrc =
    NumErrSrc'((1 << ErrCmd) | (1 << ErrSpad) | (1 << ErrCpl));

  // correctable ECC sources
  localparam int unsigned NumEccSrc = 4;
  localparam int unsigned EccSpad   = 0;
  localparam int unsigned EccSeed   = 1;
  localparam int unsigned EccMod    = 2;
  localparam int unsigned EccConst  = 3;

  // ===========================================================================
  // Descriptor layout
  // ===========================================================================

  typedef logic [15:0][WordW-1:0] rec_words_t;

  // header, 16 words
  typedef struct packed {
    logic [WordW-1:0]    checksum;      // word 15
    logic [7:0][WordW-1:0] reserved;    // words 7..14
    logic [WordW-1:0]    window_len_kib; // word 6
    logic [15:0]         reserved5;     // word 5
    logic [15:0]         window_base_hi;
    logic [WordW-1:0]    window_base_lo; // word 4
    logic [WordW-1:0]    wdog_budget;   // word 3
    logic [23:0]         reserved2;     // word 2
    logic [SlotW-1:0]    region_slots;
    logic [14:0]         reserved1b;    // word 1
    logic                wait_prev;
    logic [3:0]          reserved1a;
    logic [3:0]          step_count;
    logic [2:0]          reserved1;
    logic [LogNW-1:0]    log_n;
    logic [WordW-1:0]    job_tag;       // word 0
  } desc_hdr_t;

  // words 0 and 1 of every step record
  typedef struct packed {
    logic [17:0]         reserved1b;    // word 1
    logic [ModIdxW-1:0]  first_mod;
    logic                reserved1a;
    logic [LimbW-1:0]    limb_count;
    logic [16:0]         reserved0;     // word 0
    logic                barrier;
    logic                sync_whole;
    logic                has_producer;
    logic [StepW-1:0]    producer;
    logic [7:0]          opcode;
  } step_common_t;

  // NTT step record
  typedef struct packed {
    logic [12:0][WordW-1:0] reserved;   // words 3..15
    logic [SlotW-1:0]    slot_tmp2;     // word 2
    logic [SlotW-1:0]    slot_tmp;
    logic [SlotW-1:0]    slot_out;
    logic [SlotW-1:0]    slot_in;
    step_common_t        common;
  } ntt_rec_t;

  // LOAD and STORE step record
  typedef struct packed {
    logic [WordW-1:0]    reserved15;        // word 15
    logic [WordW-1:0]    extent_len_kib;    // word 14
    logic [15:0]         reserved13;        // word 13
    logic [15:0]         extent_base_hi;
    logic [WordW-1:0]    extent_base_lo;    // word 12
    logic [WordW-1:0]    reg_mod_len;       // word 11
    logic [WordW-1:0]    reg_incr;          // word 10
    logic [WordW-1:0]    reg_index;         // word 9
    logic [WordW-1:0]    reg_base;          // word 8
    logic [WordW-1:0]    mem_mod_len;       // word 7
    logic [WordW-1:0]    mem_incr;          // word 6
    logic [WordW-1:0]    mem_index;         // word 5
    logic [15:0]         reserved4;         // word 4
    logic [15:0]         mem_base_hi;
    logic [WordW-1:0]    mem_base_lo;       // word 3
    logic [10:0]         reserved2c;        // word 2
    logic [4:0]          reg_rc_bits;
    logic [2:0]          reserved2b;
    logic [4:0]          mem_rc_bits;
    logic [2:0]          reserved2a;
    logic [1:0]          reg_mode;
    logic [1:0]          mem_mode;
    logic                granule_burst;
    step_common_t        common;
  } xfer_rec_t;

  // vector unit step record
  typedef struct packed {
    logic [8:0][WordW-1:0] reserved;    // words 7..15
    logic [15:0]         reserved6;     // word 6
    logic [SlotW-1:0]    key_slots;
    logic [SlotW-1:0]    key_slot;
    logic [15:0]         reserved5;     // word 5
    logic [15:0]         src_addr_hi;
    logic [WordW-1:0]    src_addr_lo;   // word 4
    logic [27:0]         reserved3;     // word 3
    logic [TermW-1:0]    terms;
    logic [SlotW-1:0]    slot_out2;     // word 2
    logic [SlotW-1:0]    slot_out;
    logic [SlotW-1:0]    slot_b;
    logic [SlotW-1:0]    slot_a;
    step_common_t        common;
  } vmu_rec_t;

  // automorphism step record
  typedef struct packed {
    logic [11:0][WordW-1:0] reserved;   // words 4..15
    logic [14:0]         reserved3;     // word 3
    logic [AutKW-1:0]    k;
    logic [15:0]         reserved2;     // word 2
    logic [SlotW-1:0]    slot_out;
    logic [SlotW-1:0]    slot_in;
    step_common_t        common;
  } aut_rec_t;

  // basis conversion step record
  typedef struct packed {
    logic [9:0][WordW-1:0] reserved;    // words 6..15
    logic [15:0]         reserved5;     // word 5
    logic [15:0]         const_addr_hi;
    logic [WordW-1:0]    const_addr_lo; // word 4
    logic [9:0]          reserved3b;    // word 3
    logic [ModIdxW-1:0]  src_mod;
    logic [8:0]          reserved3a;
    logic [SrcCountW-1:0] src_count;
    logic [7:0]          reserved2;     // word 2
    logic [SlotW-1:0]    slot_tmp;
    logic [SlotW-1:0]    slot_out;
    logic [SlotW-1:0]    slot_in;
    step_common_t        common;
  } bcu_rec_t;

  // ===========================================================================
  // Records written to memory and read over APB
  // ===========================================================================

  typedef struct packed {
    logic [9:0][WordW-1:0] reserved;    // words 6..15
    logic [63:0]         detail;        // words 4..5
    logic [16:0]         reserved3;     // word 3
    logic [LimbW-1:0]    limb;
    logic [StepW-1:0]    step;
    logic [3:0]          unit;
    logic [7:0]          reserved2;     // word 2
    logic [7:0]          rule;
    logic [7:0]          cause;
    logic [3:0]          attempts;
    logic [3:0]          status;
    logic [11:0]         reserved1;     // word 1
    logic [QueueW-1:0]   queue;
    logic [RingPtrW-1:0] ring_index;
    logic [WordW-1:0]    job_tag;       // word 0
  } cpl_rec_t;

  typedef struct packed {
    logic [63:0]         detail;        // words 3..4
    logic [WordW-1:0]    job_tag;       // word 2
    logic [11:0]         reserved1;     // word 1
    logic [3:0]          attempts;
    logic [RingPtrW-1:0] ring_index;
    logic                reserved0b;    // word 0
    logic [LimbW-1:0]    limb;
    logic [StepW-1:0]    step;
    logic [3:0]          unit;
    logic [7:0]          cause;
    logic [2:0]          reserved0a;
    logic                has_job;
    logic [QueueW-1:0]   queue;
  } fault_rec_t;

  // limb trailer, one beat
  typedef struct packed {
    logic [13:0][WordW-1:0] reserved;   // words 2..15
    logic [18:0]         reserved1b;    // word 1
    logic [LogNW-1:0]    log_n;
    logic [1:0]          reserved1a;
    logic [ModIdxW-1:0]  mod_index;
    logic [WordW-1:0]    checksum;      // word 0
  } trailer_t;

  // ===========================================================================
  // AXI4 and APB4 structs (defaults for the type parameters)
  // ===========================================================================

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [1:0]          resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic    aw_ready;
    logic    w_ready;
    axi_b_t  b;
    logic    b_valid;
    logic    ar_ready;
    axi_r_t  r;
    logic    r_valid;
  } axi_rsp_t;

  typedef struct packed {
    logic                psel;
    logic                penable;
    logic                pwrite;
    logic [ApbAddrW-1:0] paddr;
    logic [ApbDataW-1:0] pwdata;
    logic [3:0]          pstrb;
    logic [2:0]          pprot;
  } apb_req_t;

  typedef struct packed {
    logic                pready;
    logic [ApbDataW-1:0] prdata;
    logic                pslverr;
  } apb_rsp_t;

  // ===========================================================================
  // Inter-unit structs
  // ===========================================================================

  // step command from the dispatcher
  typedef struct packed {
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [StepW-1:0]    step;
    logic [QueueW-1:0]   queue;
    logic [LogNW-1:0]    log_n;
    logic [PageW-1:0]    region_base;
    logic [SlotW-1:0]    region_slots;
    logic [AxiAddrW-1:0] window_base;
    logic [31:0]         window_len_kib;
    rec_words_t          rec;
  } step_cmd_t;

  // step start or limb finished
  typedef struct packed {
    logic                valid;
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [StepW-1:0]    step;
  } step_tag_t;

  typedef struct packed {
    step_tag_t start;
    step_tag_t limb;
  } unit_prog_t;

  // producer progress lookup, answered in the same cycle
  typedef struct packed {
    logic [JobW-1:0]  job;
    logic [StepW-1:0] step;
  } prog_query_t;

  // error event into the integrity unit
  typedef struct packed {
    logic                valid;
    logic                has_job;
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [QueueW-1:0]   queue;
    logic [7:0]          cause;
    logic [StepW-1:0]    step;
    logic [LimbW-1:0]    limb;
    logic [63:0]         detail;
  } err_event_t;

  // attempt start, broadcast by the command processor
  typedef struct packed {
    logic                valid;
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [QueueW-1:0]   queue;
    logic [RingPtrW-1:0] ring_index;
    logic [WordW-1:0]    job_tag;
    logic [WordW-1:0]    wdog_budget;
  } job_start_t;

  // outcome handshake
  typedef struct packed {
    logic                valid;
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
  } close_req_t;

  typedef struct packed {
    logic                valid;
    logic [JobW-1:0]     job;
    logic                ok;
  } close_rsp_t;

  // retry or final fault from the integrity unit
  typedef struct packed {
    logic                valid;
    logic [JobW-1:0]     job;
    logic [7:0]          cause;
    logic [3:0]          unit;
    logic [StepW-1:0]    step;
    logic [LimbW-1:0]    limb;
    logic [63:0]         detail;
  } retry_t;

  typedef struct packed {
    logic                valid;
    logic [JobW-1:0]     job;
    logic                quarantine;
    logic [7:0]          cause;
    logic [3:0]          unit;
    logic [StepW-1:0]    step;
    logic [LimbW-1:0]    limb;
    logic [63:0]         detail;
  } job_fault_t;

  // descriptor fetch through the load engine
  typedef struct packed {
    logic                  valid;
    logic [FetchSlotW-1:0] slot;
    logic [AxiAddrW-1:0]   addr;
  } desc_req_t;

  typedef struct packed {
    logic                  valid;
    logic [FetchSlotW-1:0] slot;
    logic [3:0]            beat;
    logic                  err;
    logic [AxiDataW-1:0]   data;
  } desc_beat_t;

  // completion record writes through the store engine
  typedef struct packed {
    logic                valid;
    logic [QueueW-1:0]   queue;
    logic [AxiAddrW-1:0] addr;
    logic [AxiDataW-1:0] data;
  } cpl_req_t;

  typedef struct packed {
    logic              valid;
    logic [QueueW-1:0] queue;
    logic              ok;
  } cpl_rsp_t;

  // modulus table
  typedef struct packed {
    logic [WordW-1:0]  q;
    logic [WordW:0]    mu;
    logic [5:0]        k;
    logic [LogNW-1:0]  max_log_n;
    logic              valid;
  } mod_entry_t;

  typedef struct packed {
    logic               valid;
    logic [ModIdxW-1:0] index;
  } mod_rd_req_t;

  typedef struct packed {
    logic       valid;
    logic       ded;
    mod_entry_t entry;
  } mod_rd_rsp_t;

  // NTT seed table
  typedef struct packed {
    logic                 valid;
    logic [SeedAddrW-1:0] addr;
    logic [WordW-1:0]     data;
  } seed_wr_t;

  typedef struct packed {
    logic               valid;
    logic [ModIdxW-1:0] index;
  } seed_ded_t;

  // key stream, started by a VMU_MAC_KEY step in the load engine's key context
  typedef struct packed {
    logic                valid;
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [StepW-1:0]    step;
    logic [QueueW-1:0]   queue;
    logic [LogNW-1:0]    log_n;
    logic [PageW-1:0]    region_base;
    logic [SlotW-1:0]    region_slots;
    logic [AxiAddrW-1:0] addr;
    logic [LimbW-1:0]    limbs;
    logic [TermW-1:0]    digits;
    logic [ModIdxW-1:0]  first_mod;
    logic [SlotW-1:0]    ring_slot;
    logic [SlotW-1:0]    ring_slots;
  } key_req_t;

  // key ring state published by the load engine
  typedef struct packed {
    logic                valid;
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [KeyPtrW-1:0]  landed;
    logic [LimbW-1:0]    checked;
  } key_stat_t;

  // key ring bursts released by the vector unit
  typedef struct packed {
    logic [KeyPtrW-1:0]  released;
  } key_rel_t;

  // constant block, fetched for a VMU_MULC or BCU step in the constant context
  typedef struct packed {
    logic                   valid;
    logic [JobW-1:0]        job;
    logic [AttemptW-1:0]    attempt;
    logic [StepW-1:0]       step;
    logic [QueueW-1:0]      queue;
    logic [LogNW-1:0]       log_n;
    logic [AxiAddrW-1:0]    addr;
    logic [ConstBurstW-1:0] bursts;
    logic [ModIdxW-1:0]     mod_index;
  } const_req_t;

  // constant beats in any order, then one done pulse once the trailer passed
  typedef struct packed {
    logic                  valid;
    logic                  done;
    logic [JobW-1:0]       job;
    logic [AttemptW-1:0]   attempt;
    logic [ConstBeatW-1:0] beat;
    logic [AxiDataW-1:0]   data;
  } const_beat_t;

  // scratchpad client ports (banks already skewed)
  typedef struct packed {
    logic                               valid;
    logic [NumBanks-1:0]                en;
    logic [NumBanks-1:0][SpadRowW-1:0]  row;
  } spad_rd_req_t;

  typedef struct packed {
    logic                               valid;
    logic [NumBanks-1:0]                poison;
    logic [NumBanks-1:0][WordW-1:0]     data;
  } spad_rd_rsp_t;

  typedef struct packed {
    logic                               valid;
    logic [NumBanks-1:0]                en;
    logic [NumBanks-1:0][SpadRowW-1:0]  row;
    logic [NumBanks-1:0][WordW-1:0]     data;
  } spad_wr_req_t;

  // control registers fanned out by the command processor
  typedef struct packed {
    logic [3:0]  retry_limit;
    logic [31:0] wdog_default;
    logic [31:0] drain_timeout;
    logic [31:0] starve_limit;
    logic        scrub_en;
    logic [23:0] scrub_interval;
  } vz_regs_t;

  // counter clear strobes from APB
  typedef struct packed {
    logic ecc_corr;
    logic ecc_uncorr;
    logic job_err;
    logic retry;
  } ctr_clear_t;

  // integrity status read over APB
  typedef struct packed {
    logic [31:0] ecc_corr;
    logic [31:0] ecc_uncorr;
    logic [31:0] job_err;
    logic [31:0] retries;
    logic [5:0]  fault_count;
    logic [15:0] fault_overflow;
    logic        fault_push;
    fault_rec_t  fault_head;
  } integ_status_t;

  // ===========================================================================
  // Helper functions
  // ===========================================================================

  // unit named in the records of an error source
  function automatic logic [3:0] vz_err_unit(input int unsigned src);
    unit_e unit;
    case (src)
      ErrCmd, ErrCpl: unit = UnitCmd;
      ErrLoad:        unit = UnitLoad;
      ErrStore:       unit = UnitStore;
      ErrSpad:        unit = UnitSpad;
      ErrNtt:         unit = UnitNtt;
      ErrVmu:         unit = UnitVmu;
      ErrAut:         unit = UnitAut;
      ErrBcu:         unit = UnitBcu;
      default:        unit = UnitNone;
    endcase
    return unit;
  endfunction

  // scratchpad skew on a region-relative word address
  function automatic logic [BankW-1:0] vz_skew_bank(input logic [RelAddrW-1:0] rel);
    logic odd_par;
    logic even_par;
    odd_par  = 1'b0;
    even_par = 1'b0;
    for (int b = 7; b < RelAddrW; b++) begin
      if (b % 2 == 1) odd_par ^= rel[b];
      else            even_par ^= rel[b];
    end
    return {rel[6] ^ odd_par, rel[5] ^ even_par, rel[4:0]};
  endfunction

  // physical row of a region-relative word address
  function automatic logic [SpadRowW-1:0] vz_spad_row(input logic [PageW-1:0] base_page,
                                                      input logic [RelAddrW-1:0] rel);
    return SpadRowW'({base_page, 5'b0}) + SpadRowW'(rel[RelAddrW-1:7]);
  endfunction

  // residue modulo 127 of a 32-bit word
  function automatic logic [ResW-1:0] vz_res127(input logic [WordW-1:0] x);
    logic [9:0] sum;
    logic [7:0] fold;
    sum  = 10'(x[6:0]) + 10'(x[13:7]) + 10'(x[20:14]) + 10'(x[27:21]) + 10'(x[31:28]);
    fold = 8'(sum[6:0]) + 8'(sum[9:7]);
    fold = 8'(fold[6:0]) + 8'(fold[7]);
    return (fold[6:0] == 7'h7f) ? 7'd0 : fold[6:0];
  endfunction

  // residue arithmetic modulo 127
  function automatic logic [ResW-1:0] vz_res_add(input logic [ResW-1:0] a, input logic [ResW-1:0] b);
    logic [7:0] s;
    s = 8'(a) + 8'(b);
    s = 8'(s[6:0]) + 8'(s[7]);
    return (s[6:0] == 7'h7f) ? 7'd0 : s[6:0];
  endfunction

  function automatic logic [ResW-1:0] vz_res_sub(input logic [ResW-1:0] a, input logic [ResW-1:0] b);
    return vz_res_add(a, 7'h7f ^ b);
  endfunction

  function automatic logic [ResW-1:0] vz_res_mul(input logic [ResW-1:0] a, input logic [ResW-1:0] b);
    logic [13:0] p;
    logic [7:0]  s;
    p = 14'(a) * 14'(b);
    s = 8'(p[6:0]) + 8'(p[13:7]);
    s = 8'(s[6:0]) + 8'(s[7]);
    return (s[6:0] == 7'h7f) ? 7'd0 : s[6:0];
  endfunction

  // descriptor checksum term of word i
  function automatic logic [WordW-1:0] vz_desc_term(input logic [WordW-1:0] w, input logic [7:0] i);
    logic [4:0] r;
    r = i[4:0];
    return (w << r) | (w >> (6'd32 - {1'b0, r}));
  endfunction

endpackage
