// =============================================================================
// vz_store_pkg.sv : store engine internal sizes and records
// =============================================================================

package vz_store_pkg;

  import vz_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // write trackers, AXI ID = tracker index
  localparam int unsigned NumTrk = 1 << AxiIdW;
  localparam int unsigned TrkW = AxiIdW;

  // STORE step records, and the share one job may hold
  localparam int unsigned NumRec = 16;
  localparam int unsigned RecW = $clog2(NumRec);
  localparam int unsigned RecPerJob = 2;

  // limbs with writes outstanding
  localparam int unsigned NumEnt = 32;
  localparam int unsigned EntW = $clog2(NumEnt);

  // checksum accumulators
  localparam int unsigned NumAcc = 2;
  localparam int unsigned AccW = 1;

  // bursts queued per port between AW and the last W beat
  localparam int unsigned CmdDepth = 4;
  localparam int unsigned CmdPtrW = $clog2(CmdDepth);

  // a data burst is two scratchpad rows of eight beats
  localparam int unsigned BeatW = $clog2(BurstBeats);
  localparam int unsigned SkewW = 2;

  // burst index within a limb, the trailer takes index N/256
  localparam int unsigned BurstIdxW = 9;
  localparam int unsigned DataIdxW = 8;
  localparam int unsigned LimbCntW = 9;
  localparam int unsigned BeatCntW = DataIdxW + 1 + BeatW;

  // quad address widths, one spare bit catches a wrap
  localparam int unsigned MemAddrW = AxiAddrW + 1;
  localparam int unsigned BlkW = 33;
  localparam int unsigned KibW = MemAddrW - 10;
  localparam int unsigned BlkShift = 8;

  // checksum widths
  localparam int unsigned CsumW = 64;
  localparam int unsigned BeatIdxW = DataIdxW + BeatW;

  // tracker record keeps the address above the beat offset
  localparam int unsigned TrkAddrW = AxiAddrW - 6;

  // ===========================================================================
  // Records
  // ===========================================================================

  typedef enum logic [1:0] {
    KindData    = 2'd0,
    KindTrailer = 2'd1,
    KindCpl     = 2'd2
  } wr_kind_e;

  // STORE step as queued
  typedef struct packed {
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [StepW-1:0]    step;
    logic [LogNW-1:0]    log_n;
    logic [PageW-1:0]    region_base;
    logic [SlotW-1:0]    region_slots;
    logic [KibW-2:0]     window_base_kib;
    logic [31:0]         window_len_kib;
    logic [LimbW-1:0]    limb_count;
    logic [ModIdxW-1:0]  first_mod;
    logic [StepW-1:0]    producer;
    logic                has_producer;
    logic                sync_whole;
    logic                granule_burst;
    agu_mode_e           mem_mode;
    agu_mode_e           reg_mode;
    logic [4:0]          mem_rc_bits;
    logic [4:0]          reg_rc_bits;
    logic [AxiAddrW-1:0] mem_base;
    logic [WordW-1:0]    mem_index;
    logic [WordW-1:0]    mem_incr;
    logic [WordW-1:0]    mem_mod_len;
    logic [WordW-1:0]    reg_base;
    logic [WordW-1:0]    reg_index;
    logic [WordW-1:0]    reg_incr;
    logic [WordW-1:0]    reg_mod_len;
  } st_step_t;

  // progress of a step record between the limbs it has issued
  typedef struct packed {
    logic [LimbW-1:0] limb;
    logic [WordW-1:0] mem_index;
    logic [WordW-1:0] reg_index;
    logic [EntW-1:0]  prev_ent;
  } st_rec_state_t;

  // record handed back at the end of a limb, done when the step is over
  typedef struct packed {
    logic            valid;
    logic [RecW-1:0] idx;
    logic            done;
    st_rec_state_t   state;
  } st_wb_t;

  // modulus of a limb, for its trailer
  typedef struct packed {
    logic [WordW-1:0]   q;
    logic [WordW:0]     mu;
    logic [5:0]         k;
    logic [ModIdxW-1:0] index;
  } st_mod_t;

  // checked burst from address generation
  typedef struct packed {
    wr_kind_e              kind;
    logic                  first;
    logic [LimbW-1:0]      limb;
    logic [DataIdxW-1:0]   bidx;
    logic [AxiAddrW-1:0]   addr;
    logic [SpadRowW-1:0]   row;
    logic [SkewW-1:0]      skew0;
    logic [SkewW-1:0]      skew1;
    logic [7:0]            cause;
    logic [63:0]           detail;
    st_mod_t               modulus;
  } st_cand_t;

  // limb entry allocation, linked behind the previous limb of the step
  typedef struct packed {
    logic                valid;
    logic [EntW-1:0]     ent;
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [StepW-1:0]    step;
    logic [LimbW-1:0]    limb;
    logic                link;
    logic [EntW-1:0]     prev;
  } st_alloc_t;

  // limb entry closed, every burst of the limb issued or dropped
  typedef struct packed {
    logic            valid;
    logic [EntW-1:0] ent;
    logic            err;
  } st_close_t;

  // accumulator opened at the first burst of a limb
  typedef struct packed {
    logic            valid;
    logic [AccW-1:0] acc;
    st_mod_t         modulus;
    logic [LogNW-1:0] log_n;
  } st_acc_open_t;

  // accumulator closed with the number of beats it will receive
  typedef struct packed {
    logic                valid;
    logic [AccW-1:0]     acc;
    logic                trailer;
    logic [BeatCntW-1:0] beats;
  } st_acc_close_t;

  // burst handed to a port
  typedef struct packed {
    wr_kind_e            kind;
    logic [AxiAddrW-1:0] addr;
    logic [EntW-1:0]     ent;
    logic [JobW-1:0]     job;
    logic [AccW-1:0]     acc;
    logic [DataIdxW-1:0] bidx;
    logic [SpadRowW-1:0] row;
    logic [SkewW-1:0]    skew0;
    logic [SkewW-1:0]    skew1;
  } st_push_t;

  // place of a beat in the port's burst buffers: buffer half and burst row
  typedef struct packed {
    logic half;
    logic upper;
  } st_slot_t;

  // beat read offered by a port for one group of 16 banks
  typedef struct packed {
    logic [JobW-1:0]     job;
    logic [SpadRowW-1:0] row;
    st_slot_t            slot;
  } st_rdreq_t;

  // tag of a granted beat read
  typedef struct packed {
    logic [$clog2(AxiPorts)-1:0] port;
    st_slot_t                    slot;
  } st_rdtag_t;

  // data beat leaving a port, into the checksum
  typedef struct packed {
    logic                valid;
    logic [AccW-1:0]     acc;
    logic [BeatIdxW-1:0] index;
    logic [AxiDataW-1:0] data;
  } st_sum_t;

  // data beat sent with a word read poisoned
  typedef struct packed {
    logic            valid;
    logic [EntW-1:0] ent;
    logic [63:0]     detail;
  } st_poison_t;

  // write response after the tracker lookup
  typedef struct packed {
    logic                valid;
    wr_kind_e            kind;
    logic [EntW-1:0]     ent;
    logic [1:0]          resp;
    logic [AxiAddrW-1:0] addr;
  } st_bdone_t;

  // error of one job attempt, before the first-error filter
  typedef struct packed {
    logic                valid;
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [7:0]          cause;
    logic [StepW-1:0]    step;
    logic [LimbW-1:0]    limb;
    logic [63:0]         detail;
  } st_err_t;

  // finished trailer of an accumulator
  typedef struct packed {
    logic               valid;
    logic [WordW-1:0]   checksum;
    logic [ModIdxW-1:0] mod_index;
    logic [LogNW-1:0]   log_n;
  } st_trl_t;

endpackage
