// =============================================================================
// vz_tb_pkg.sv : shared state of the top-level testbench
// =============================================================================

package vz_tb_pkg;

  import vz_pkg::*;

  // ===========================================================================
  // Types
  // ===========================================================================

  // the full 16 MiB scratchpad for cases that need it, else the reduced one
`ifdef VZ_TB_FULL_SPAD
  localparam vz_cfg_t TbCfg = VzDefaultCfg;
`else
  localparam vz_cfg_t TbCfg = VzSimCfg;
`endif

  localparam int unsigned BeatAddrW = AxiAddrW - 6;
  localparam int unsigned FaultW    = 5 * WordW;
  localparam int unsigned MaxShown  = 40;
  localparam int unsigned MaxErrors = 500;

  typedef logic [AxiDataW-1:0]  beat_t;
  typedef logic [BeatAddrW-1:0] beat_addr_t;
  typedef logic [AxiAddrW-1:0]  addr_t;
  typedef logic [FaultW-1:0]    fault_t;

  typedef enum int {
    InjFlip,
    InjReadErr,
    InjWriteErr,
    InjBHold,
    InjAwHold,
    InjReadyHold,
    InjBHoldCpl,
    InjRHold,
    InjBDefer,
    InjRGate,
    InjBGate
  } inj_kind_e;

  // addr_high is zero for one address, else the end of a range of beats
  typedef struct {
    inj_kind_e   kind;
    addr_t       addr;
    addr_t       addr_high;
    int unsigned word;
    int unsigned bitpos;
    int unsigned count;
    logic [1:0]  resp;
    int unsigned fired;
    int unsigned cycles;
    longint unsigned release_at;
  } inject_t;

  typedef struct {
    addr_t low;
    addr_t high;
  } range_t;

  typedef struct {
    int unsigned queue;
    addr_t       base;
    int unsigned size_log;
  } ring_t;

  // a record may have a second accepted form where timing decides the outcome
  typedef struct {
    beat_t data;
    beat_t mask;
    bit    has_alt;
    beat_t alt_data;
    beat_t alt_mask;
  } cpl_exp_t;

  typedef struct {
    fault_t data;
    fault_t mask;
    bit     matched;
    bit     has_alt;
    fault_t alt_data;
    fault_t alt_mask;
  } fault_exp_t;

  // traffic and abort timing of one job, by its read and write ranges
  typedef struct {
    bit              used;
    addr_t           rd_low;
    addr_t           rd_high;
    addr_t           wr_low;
    addr_t           wr_high;
    bit              err_seen;
    longint unsigned err_cycle;
    int unsigned     err_beats;
    bit              any_seen;
    longint unsigned last_any;
    bit              late_seen;
    longint unsigned last_new;
    int unsigned     late_w;
    int unsigned     all_ar;
    int unsigned     all_aw;
    int unsigned     done_ar;
    int unsigned     done_aw;
    int unsigned     zero_w;
    longint unsigned rd_beats;
    longint unsigned wr_beats;
    longint unsigned snap_rd;
    longint unsigned snap_wr;
    longint unsigned snap_cycle;
  } watch_t;

  // scratchpad activity, busy and error timing of one compute unit
  typedef struct {
    longint unsigned rd_count;
    longint unsigned last_rd;
    bit              err_seen;
    longint unsigned err_cycle;
    bit              busy_at_err;
    bit              busy_fell;
    longint unsigned busy_fall;
    longint unsigned late_rd;
    longint unsigned last_late_rd;
  } probe_t;

  // a doorbell of a timed fault record, delay cycles after the first one
  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
    longint      delay;
  } bell_t;

  // a register read and its expected value under a mask
  typedef struct {
    logic [15:0] addr;
    logic [31:0] value;
    logic [31:0] mask;
  } reg_check_t;

  // scratchpad, seed-table or modulus-table word poked between clock edges
  typedef struct {
    bit              valid;
    int unsigned     bank;
    int unsigned     row;
    logic [CodeW-1:0] mask;
  } poke_t;

  // ===========================================================================
  // Card memory and the expected image
  // ===========================================================================

  beat_t mem      [beat_addr_t];
  beat_t exp_mem  [beat_addr_t];
  beat_t exp_mask [beat_addr_t];

  // ===========================================================================
  // Knobs set by the case script
  // ===========================================================================

  int unsigned rlat_min   = 1;
  int unsigned rlat_max   = 200;
  int unsigned rlat_fixed = 0;
  int unsigned blat_min   = 1;
  int unsigned blat_max   = 60;
  int unsigned bp_ar      = 20;
  int unsigned bp_r       = 20;
  int unsigned bp_aw      = 20;
  int unsigned bp_w       = 20;
  int unsigned bp_b       = 20;
  longint unsigned timeout_cycles = 64'd3_000_000;

  // ===========================================================================
  // Declarations from the model
  // ===========================================================================

  localparam int unsigned NumWatches = 4;
  localparam int unsigned AbortBound = 64;
  localparam int unsigned ForcedBfly = 5;
  localparam int unsigned ForcedLane = 37;

  // scratchpad compute clients: 0 NTT, 1 vector, 2 automorphism, 3 basis conversion
  localparam int unsigned NumClients = 4;

  // compute units the testbench probes: 0 automorphism, 1 basis conversion
  localparam int unsigned NumProbes = 2;
  localparam int unsigned ProbeAut  = 0;
  localparam int unsigned ProbeBcu  = 1;

  // force sites of a probe: its first site, or the operand register of a
  // conversion lane, which the scaling and accumulation passes both load
  localparam int unsigned NumSites    = 2;
  localparam int unsigned SiteFirst   = 0;
  localparam int unsigned SiteOperand = 1;

  // constant RAM of the basis conversion unit: word w in bank w[3:0], row w[11:4]
  localparam int unsigned ConstBanks = 16;
  localparam logic [NumProbes-1:0] ProbesPresent = 2'b11;

  inject_t     injects[$];
  range_t      write_ranges[$];
  ring_t       cpl_rings[$];
  logic [31:0] store_q[addr_t];
  cpl_exp_t    cpl_exp[NumQueues][$];
  fault_exp_t  fault_exp[$];

  // ===========================================================================
  // Run-time state
  // ===========================================================================

  int unsigned     errors = 0;
  longint unsigned cycle = 0;
  int unsigned     port_reads[AxiPorts];
  int unsigned     cpl_writes[int unsigned];
  bit              cpl_pending[NumQueues];
  int unsigned     cpl_pending_ring[NumQueues];
  int unsigned     held_b[addr_t];
  bit              irq_mode = 1'b0;

  // W beats of deferred bursts, written into memory with their B
  beat_t               defer_data[beat_addr_t];
  logic [AxiStrbW-1:0] defer_strb[beat_addr_t];

  // events the script can wait for or time
  longint unsigned marks[int unsigned];
  longint unsigned spans[int unsigned];
  longint unsigned cpl_written[int unsigned];
  longint unsigned cpl_acked[int unsigned];

  // a completion record's B held until the host times a register write on it,
  // the access phase of the last APB access and the last seed-table error
  bit              meet_armed = 1'b0;
  int unsigned     meet_key = 0;
  longint unsigned meet_open = 0;
  longint unsigned apb_access_cycle = 0;
  logic [15:0]     apb_access_addr = '0;
  longint unsigned seed_ded_cycle = 0;
  longint unsigned seed_ded_count = 0;
  longint unsigned irq_rise_cycle = 0;
  longint unsigned irq_rises[$];
  longint unsigned r_seen[addr_t];
  longint unsigned ar_taken[addr_t];
  longint unsigned aw_seen[addr_t];
  int unsigned     aw_count[addr_t];
  int unsigned     b_done[addr_t];
  longint unsigned ready_hold_until = 0;
  longint unsigned w_hold_until = 0;
  longint unsigned bursts_checked = 0;
  watch_t          watches[NumWatches] = '{default: '{default: '0}};

  // read-port use over the R beats of one address range
  addr_t           busy_low = '0;
  addr_t           busy_high = '0;
  longint unsigned busy_first = 0;
  longint unsigned busy_last = 0;
  longint unsigned busy_beats[AxiPorts] = '{default: 0};

  // how each read-port cycle of the busy range was spent, and the vector
  // unit's key-ring reads; counted from the first beat, kept at the last
  typedef enum int unsigned {
    PerfBeat,
    PerfSkidFull,
    PerfIssuing,
    PerfArWait,
    PerfWindow,
    PerfRing,
    PerfSlots,
    PerfTracker,
    PerfPipeline,
    PerfStreamIdle,
    NumPerf
  } perf_e;

  typedef enum int unsigned {
    VmuRead,
    VmuKeyWait,
    VmuGrantRefused,
    VmuCredit,
    NumVmuPerf
  } vmu_perf_e;

  longint unsigned perf_cnt[AxiPorts][NumPerf] = '{default: '{default: 0}};
  longint unsigned perf_snap[AxiPorts][NumPerf] = '{default: '{default: 0}};
  longint unsigned vmu_cnt[NumVmuPerf] = '{default: 0};
  longint unsigned vmu_snap[NumVmuPerf] = '{default: 0};

  // key stream issue state over the busy range, not exclusive, and how far
  // the issued count ran ahead of the landed count
  typedef enum int unsigned {
    KeyStreamCycles,
    KeyStopRing,
    KeyStopSlots,
    KeyStopWindows,
    KeyLagPastMark,
    NumKeyStop
  } key_stop_e;

  localparam longint unsigned KeyLagMark = 128;

  longint unsigned key_stop_cnt[NumKeyStop] = '{default: 0};
  longint unsigned key_stop_snap[NumKeyStop] = '{default: 0};
  longint unsigned key_lag_peak = 0;
  longint unsigned key_lag_snap = 0;

  // key stream aborts and constant bursts beside a full port
  longint unsigned key_window_held = 0;
  int unsigned     key_aborts = 0;
  int unsigned     key_full_aborts = 0;
  longint unsigned const_beside_full = 0;

  // responses held at a gate until the host opens it, by burst address: the
  // cycle from which it is open, the responses waiting, the channel, port
  // and beat count of the last one held, and the first and last handshake
  // of the last one let through
  longint unsigned gate_open_at[addr_t];
  int unsigned     gate_held[addr_t];
  bit              gate_read[addr_t];
  int unsigned     gate_port[addr_t];
  int unsigned     gate_beats[addr_t];
  longint unsigned gate_first[addr_t];
  longint unsigned gate_last[addr_t];

  // fault injection into the design's RAMs and butterflies
  poke_t           spad_poke = '{default: '0};
  poke_t           seed_poke = '{default: '0};
  int unsigned     bfly_force_cycles = 0;
  int unsigned     lane_force_cycles = 0;
  longint unsigned lane_rows = 0;
  probe_t          probes[NumProbes] = '{default: '{default: '0}};
  int unsigned     unit_force_cycles[NumProbes] = '{default: 0};
  int unsigned     unit_force_site[NumProbes] = '{default: 0};
  bit              probes_armed = 1'b0;
  bit              abort_seen = 1'b0;
  longint unsigned abort_cycle = 0;
  bit [NumProbes-1:0] abort_units = '0;
  longint unsigned const_done_count = 0;
  longint unsigned const_both_cycles = 0;
  poke_t           const_poke = '{default: '0};
  poke_t           mod_poke = '{default: '0};
  int unsigned     sum_force_cycles = 0;
  longint unsigned sum_rows = 0;
  int unsigned     aut_drop_rows = 0;
  longint unsigned bfly_changes = 0;

  // words that a force changed while the design took them
  longint unsigned bfly_injected = 0;
  longint unsigned lane_injected = 0;
  longint unsigned sum_injected = 0;
  longint unsigned unit_injected[NumProbes] = '{default: 0};
  bit              test_done = 1'b0;
  bit              powered = 1'b0;

  // NTT window: from its first scratchpad grant after ntt_arm to its last,
  // with the traffic of one watch and the longest transfer beat waits in it.
  // unit_arm opens the same window on another compute client.
  bit              ntt_armed = 1'b0;
  int unsigned     window_client = 0;
  bit              ntt_seen = 1'b0;
  int unsigned     ntt_watch = 0;
  longint unsigned ntt_first = 0;
  longint unsigned ntt_last = 0;
  longint unsigned ntt_rd_first = 0;
  longint unsigned ntt_wr_first = 0;
  longint unsigned ntt_rd_last = 0;
  longint unsigned ntt_wr_last = 0;
  int unsigned     max_store_wait = 0;
  int unsigned     max_load_wait = 0;

  // what the port checkers saw, per port
  int unsigned     axi_exits[AxiPorts] = '{default: 0};
  int unsigned     axi_late_bready[AxiPorts] = '{default: 0};
  int unsigned     axi_late_rready[AxiPorts] = '{default: 0};
  int unsigned     axi_rd_peak[AxiPorts] = '{default: 0};
  int unsigned     axi_wr_peak[AxiPorts] = '{default: 0};
  int unsigned     axi_aw_ahead_peak[AxiPorts] = '{default: 0};
  longint unsigned axi_w_ahead[AxiPorts] = '{default: 0};
  int unsigned     axi_rready_low_peak[AxiPorts] = '{default: 0};
  longint unsigned axi_stalls[AxiPorts][3] = '{default: '{default: 0}};

  function automatic void fail(string msg);
    errors++;
    if (errors <= MaxShown) $display("[%0d] ERROR: %s", cycle, msg);
    if (errors == MaxShown) $display("[%0d] further errors not shown", cycle);
    if (errors == MaxErrors) begin
      $display("TB RESULT: FAIL (%0d errors, stopped)", errors);
      $finish;
    end
  endfunction

  function automatic int unsigned reads_outstanding();
    int unsigned total = 0;
    for (int p = 0; p < AxiPorts; p++) total += port_reads[p];
    return total;
  endfunction

  // ===========================================================================
  // Memory access
  // ===========================================================================

  function automatic beat_t mem_read(addr_t addr);
    beat_addr_t key = addr[AxiAddrW-1:6];
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  function automatic void mem_write(addr_t addr, beat_t data, logic [AxiStrbW-1:0] strb);
    beat_addr_t key = addr[AxiAddrW-1:6];
    beat_t      old = mem.exists(key) ? mem[key] : '0;
    for (int b = 0; b < AxiStrbW; b++) begin
      if (strb[b]) old[8*b +: 8] = data[8*b +: 8];
    end
    mem[key] = old;
  endfunction

  // ===========================================================================
  // Injected faults
  // ===========================================================================

  function automatic bit inject_fires(int index);
    if (injects[index].count == 0) begin
      injects[index].fired++;
      return 1'b1;
    end
    if (injects[index].fired < injects[index].count) begin
      injects[index].fired++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit inject_hits(int index, addr_t addr);
    if (injects[index].addr_high == '0) return injects[index].addr == addr;
    return addr >= injects[index].addr && addr < injects[index].addr_high;
  endfunction

  // flip and response of one R beat
  function automatic logic [1:0] inject_read(addr_t addr, ref beat_t data);
    logic [1:0] resp = AxiRespOkay;
    foreach (injects[i]) begin
      if (!inject_hits(i, {addr[AxiAddrW-1:6], 6'b0})) continue;
      if (injects[i].kind == InjFlip && inject_fires(i)) begin
        data[WordW*injects[i].word + injects[i].bitpos] ^= 1'b1;
      end else if (injects[i].kind == InjReadErr && inject_fires(i)) begin
        resp = injects[i].resp;
      end
    end
    return resp;
  endfunction

  // B response of the write burst that starts at addr
  function automatic logic [1:0] inject_write(addr_t addr);
    logic [1:0] resp = AxiRespOkay;
    foreach (injects[i]) begin
      if (injects[i].kind == InjWriteErr && injects[i].addr == addr && inject_fires(i)) begin
        resp = injects[i].resp;
      end
    end
    return resp;
  endfunction

  // cycles of the first firing hold of this kind on the burst at addr, for
  // the B latency (bhold and bdefer) or the R latency (rhold)
  function automatic int unsigned inject_cycles(inj_kind_e kind, addr_t addr);
    foreach (injects[i]) begin
      if (injects[i].kind == kind && injects[i].addr == addr && inject_fires(i)) begin
        if (kind == InjRHold) begin
          $display("[%0d] R data of the burst at %h held for %0d cycles", cycle, addr,
                   injects[i].cycles);
        end
        return injects[i].cycles;
      end
    end
    return 0;
  endfunction

  // R data or B of the burst at addr held at a gate, counted as waiting there
  function automatic bit inject_gate(inj_kind_e kind, int unsigned port, addr_t addr,
                                     int unsigned beats);
    foreach (injects[i]) begin
      if (injects[i].kind == kind && injects[i].addr == addr && inject_fires(i)) begin
        if (!gate_held.exists(addr)) gate_held[addr] = 0;
        gate_held[addr]++;
        gate_read[addr]  = kind == InjRGate;
        gate_port[addr]  = port;
        gate_beats[addr] = beats;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit gate_is_open(addr_t addr);
    return gate_open_at.exists(addr) && gate_open_at[addr] <= cycle;
  endfunction

  // a gated response taken: the gate closes behind its last handshake
  function automatic void gate_pass(addr_t addr, bit first, bit last);
    if (first) gate_first[addr] = cycle;
    if (!last) return;
    gate_last[addr] = cycle;
    gate_held[addr]--;
    gate_open_at.delete(addr);
  endfunction

  // B of the burst at addr held until a completion record is acknowledged,
  // returns the index of the injection or -1
  function automatic int inject_bhold_cpl(addr_t addr);
    foreach (injects[i]) begin
      if (injects[i].kind == InjBHoldCpl && injects[i].addr == addr && inject_fires(i)) return i;
    end
    return -1;
  endfunction

  // ARREADY and AWREADY of every port low for a while once the AR at addr is taken
  function automatic void inject_ready_hold(addr_t addr);
    foreach (injects[i]) begin
      if (injects[i].kind == InjReadyHold && injects[i].addr == addr && inject_fires(i)) begin
        ready_hold_until = cycle + longint'(injects[i].cycles);
        $display("[%0d] ARREADY and AWREADY held low for %0d cycles", cycle, injects[i].cycles);
      end
    end
  endfunction

  // AWREADY held low from the first cycle the AW at addr is presented
  function automatic bit inject_awhold(addr_t addr);
    foreach (injects[i]) begin
      if (injects[i].kind != InjAwHold || injects[i].addr != addr) continue;
      if (injects[i].fired == 0) begin
        injects[i].fired = 1;
        injects[i].release_at = cycle + longint'(injects[i].cycles);
      end
      if (cycle < injects[i].release_at) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Write invariants
  // ===========================================================================

  function automatic bit write_allowed(addr_t low, addr_t high);
    foreach (write_ranges[i]) begin
      if (low >= write_ranges[i].low && high <= write_ranges[i].high) return 1'b1;
    end
    return 1'b0;
  endfunction

  // limb words below q
  function automatic void check_write_beat(addr_t addr, beat_t data, logic [AxiStrbW-1:0] strb);
    addr_t burst = {addr[AxiAddrW-1:10], 10'b0};
    if (strb == '0) return;
    if (store_q.exists(burst)) begin
      for (int w = 0; w < BeatWords; w++) begin
        if (strb[4*w +: 4] != 4'b0 && data[WordW*w +: WordW] >= store_q[burst]) begin
          fail($sformatf("stored word %0d of beat %h is %h, not below q %h", w, addr,
                         data[WordW*w +: WordW], store_q[burst]));
        end
      end
    end
  endfunction

  // queue whose completion ring holds addr, or -1
  function automatic int cpl_queue_of(addr_t addr);
    foreach (cpl_rings[i]) begin
      addr_t ring_end = cpl_rings[i].base + (addr_t'(64) << cpl_rings[i].size_log);
      if (addr >= cpl_rings[i].base && addr < ring_end) return int'(cpl_rings[i].queue);
    end
    return -1;
  endfunction

  // completion write: right ring, one record in flight, once acknowledged OKAY
  function automatic void check_cpl_write(int queue, addr_t addr, beat_t data, logic [1:0] resp);
    int unsigned ring = int'(data[WordW +: 16]);
    int unsigned key = (queue << 16) | ring;
    if (int'(data[WordW+16 +: QueueW]) != queue) begin
      fail($sformatf("completion of queue %0d ring index %0d written into the ring of queue %0d at %h",
                     data[WordW+16 +: QueueW], ring, queue, addr));
    end
    if (cpl_pending[queue] && cpl_pending_ring[queue] != ring) begin
      fail($sformatf("queue %0d: completion %0d written while completion %0d is unacknowledged",
                     queue, ring, cpl_pending_ring[queue]));
    end
    cpl_pending[queue] = 1'b1;
    cpl_pending_ring[queue] = ring;
    if (resp != AxiRespOkay) return;
    if (!cpl_writes.exists(key)) cpl_writes[key] = 0;
    cpl_writes[key]++;
    if (cpl_writes[key] > 1) begin
      fail($sformatf("completion entry of queue %0d ring index %0d written %0d times", queue, ring,
                     cpl_writes[key]));
    end
  endfunction

  // ===========================================================================
  // Job watches: traffic and the abort bound
  // ===========================================================================

  function automatic bit in_range(addr_t addr, addr_t low, addr_t high);
    return addr >= low && addr < high;
  endfunction

  function automatic void watch_error(int unsigned index, string what);
    if (!watches[index].used || watches[index].err_seen) return;
    watches[index].err_seen  = 1'b1;
    watches[index].err_cycle = cycle;
    $display("[%0d] watch %0d: first error (%s)", cycle, index, what);
  endfunction

  // an R beat taken, with its response
  function automatic void watch_read(addr_t addr, logic [1:0] resp);
    for (int i = 0; i < NumWatches; i++) begin
      if (!watches[i].used || !in_range(addr, watches[i].rd_low, watches[i].rd_high)) continue;
      watches[i].rd_beats++;
      if (resp != AxiRespOkay) begin
        watches[i].err_beats++;
        watch_error(i, $sformatf("read response %0d at %h", resp, addr));
      end
    end
  endfunction

  // a B taken for the burst at addr
  function automatic void watch_bresp(addr_t addr, logic [1:0] resp);
    for (int i = 0; i < NumWatches; i++) begin
      if (!watches[i].used || !in_range(addr, watches[i].wr_low, watches[i].wr_high)) continue;
      if (resp != AxiRespOkay) watch_error(i, $sformatf("write response %0d at %h", resp, addr));
    end
  endfunction

  // an AR or AW presented for the first time in this cycle
  function automatic void watch_new_request(string channel, int port, addr_t addr);
    for (int i = 0; i < NumWatches; i++) begin
      bit hit;
      if (!watches[i].used) continue;
      hit = channel == "AR" ? in_range(addr, watches[i].rd_low, watches[i].rd_high)
                            : in_range(addr, watches[i].wr_low, watches[i].wr_high);
      if (!hit) continue;
      watches[i].any_seen = 1'b1;
      watches[i].last_any = cycle;
      if (!watches[i].err_seen || cycle < watches[i].err_cycle) continue;
      watches[i].late_seen = 1'b1;
      watches[i].last_new  = cycle;
      $display("[%0d] watch %0d: new %s at %h on port %0d, %0d cycles after the error", cycle, i,
               channel, addr, port, cycle - watches[i].err_cycle);
    end
  endfunction

  // an AR or AW taken; after the error it is one presented before the error
  // when the abort bound holds
  function automatic void watch_handshake(string channel, addr_t addr);
    for (int i = 0; i < NumWatches; i++) begin
      bit hit;
      if (!watches[i].used) continue;
      hit = channel == "AR" ? in_range(addr, watches[i].rd_low, watches[i].rd_high)
                            : in_range(addr, watches[i].wr_low, watches[i].wr_high);
      if (!hit) continue;
      if (channel == "AR") watches[i].all_ar++;
      else watches[i].all_aw++;
      if (!watches[i].err_seen) continue;
      if (channel == "AR") watches[i].done_ar++;
      else watches[i].done_aw++;
    end
  endfunction

  // a W beat of the burst at addr, first presented in cycle shown
  function automatic void watch_write(addr_t addr, logic [AxiStrbW-1:0] strb,
                                      longint unsigned shown);
    for (int i = 0; i < NumWatches; i++) begin
      if (!watches[i].used || !in_range(addr, watches[i].wr_low, watches[i].wr_high)) continue;
      if (strb != '0) watches[i].wr_beats++;
      if (watches[i].err_seen && strb == '0 && shown > watches[i].err_cycle) watches[i].zero_w++;
      if (watches[i].err_seen && strb != '0 && shown > watches[i].err_cycle + longint'(AbortBound)) begin
        watches[i].late_w++;
        $display("[%0d] watch %0d: W beat of the burst at %h with WSTRB %h, presented %0d cycles after the error",
                 cycle, i, addr, strb, shown - watches[i].err_cycle);
      end
    end
  endfunction

  // ===========================================================================
  // Read-port use
  // ===========================================================================

  function automatic void busy_beat(int port, addr_t addr);
    longint unsigned total = 0;
    if (addr < busy_low || addr >= busy_high) return;
    foreach (busy_beats[p]) total += busy_beats[p];
    if (total == 0) busy_first = cycle;
    busy_last = cycle;
    busy_beats[port]++;
    perf_snap = perf_cnt;
    vmu_snap  = vmu_cnt;
    key_stop_snap = key_stop_cnt;
    key_lag_snap  = key_lag_peak;
  endfunction

  // ===========================================================================
  // Record decoding for messages
  // ===========================================================================

  function automatic string cpl_text(beat_t rec);
    return $sformatf("tag %h ring %0d queue %0d status %0d attempts %0d cause %0d rule %0d unit %0d step %0d limb %0d detail %h",
                     rec[31:0], rec[47:32], rec[51:48], rec[67:64], rec[71:68], rec[79:72],
                     rec[87:80], rec[99:96], rec[103:100], rec[110:104], rec[191:128]);
  endfunction

  function automatic bit cpl_matches(cpl_exp_t expected, beat_t rec);
    if ((rec & expected.mask) == (expected.data & expected.mask)) return 1'b1;
    return expected.has_alt && (rec & expected.alt_mask) == (expected.alt_data & expected.alt_mask);
  endfunction

  function automatic bit fault_matches(fault_exp_t expected, fault_t rec);
    if ((rec & expected.mask) == (expected.data & expected.mask)) return 1'b1;
    return expected.has_alt && (rec & expected.alt_mask) == (expected.alt_data & expected.alt_mask);
  endfunction

  function automatic string fault_text(fault_t rec);
    return $sformatf("queue %0d has_job %0d cause %0d unit %0d step %0d limb %0d ring %0d attempts %0d tag %h detail %h",
                     rec[3:0], rec[4], rec[15:8], rec[19:16], rec[23:20], rec[30:24], rec[47:32],
                     rec[51:48], rec[95:64], rec[159:96]);
  endfunction

endpackage
