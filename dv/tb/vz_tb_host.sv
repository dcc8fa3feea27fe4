// =============================================================================
// vz_tb_host.sv : host model running the case script over APB
// =============================================================================

module vz_tb_host
  import vz_pkg::*;
  import vz_tb_pkg::*;
(
  input  logic     clk_i,
  input  logic     in_reset_i,
  output logic     rst_no,
  output apb_req_t apb_req_o,
  input  apb_rsp_t apb_rsp_i,
  input  logic     irq_i
);

  localparam int unsigned ApbWaitLimit = 64;
  localparam int unsigned PollGap      = 16;
  localparam int unsigned FaultWait    = 4000;
  localparam int unsigned AccessLead   = 2;

  localparam logic [15:0] RegStatus     = 16'h008;
  localparam logic [15:0] RegIrqStatus  = 16'h020;
  localparam logic [15:0] RegIrqEnable  = 16'h024;
  localparam logic [15:0] RegFaultCount = 16'h040;
  localparam logic [15:0] RegFaultPop   = 16'h044;
  localparam logic [15:0] RegFaultRec0  = 16'h048;
  localparam logic [15:0] QueueBase     = 16'h100;
  localparam logic [15:0] QueueStride   = 16'h040;
  localparam logic [15:0] QCrSizeLog    = 16'h01C;
  localparam logic [15:0] QCrHead       = 16'h020;
  localparam logic [15:0] QCrTail       = 16'h024;

  clocking cb @(posedge clk_i);
    default input #1step output #0;
    input  apb_rsp_i;
    input  irq_i;
    input  in_reset_i;
    output apb_req_o;
  endclocking

  // software view of the completion rings
  int unsigned cr_head[NumQueues];
  int unsigned cpl_taken[NumQueues];
  logic [31:0] irq_enable;

  // PSTRB of writes and PPROT of every access, fixed or drawn per access
  logic [3:0] write_strb  = 4'hF;
  logic [2:0] access_prot = 3'b000;
  bit         strb_random = 1'b0;
  bit         prot_random = 1'b0;

  // A chained access starts its setup phase at the edge that ends the access
  // phase before it, as APB allows, instead of after an idle cycle.
  bit              apb_chain = 1'b0;
  realtime         apb_end = -1.0;

  // accesses in order: access phase, address and read data
  bit              log_on = 1'b0;
  longint unsigned log_cycle[$];
  logic [15:0]     log_addr[$];
  logic [31:0]     log_data[$];

  // ===========================================================================
  // APB driver
  // ===========================================================================

  // APB4 keeps PSTRB low on reads
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit slverr, output int unsigned waits);
    apb_req_t req = '0;
    req.psel   = 1'b1;
    req.pwrite = write;
    req.paddr  = addr;
    req.pwdata = wdata;
    req.pstrb  = !write ? 4'h0 : strb_random ? 4'($urandom) : write_strb;
    req.pprot  = prot_random ? 3'($urandom) : access_prot;
    if (!apb_chain || $realtime != apb_end) @(cb);
    cb.apb_req_o <= req;
    req.penable = 1'b1;
    @(cb);
    cb.apb_req_o <= req;
    waits = 0;
    forever begin
      @(cb);
      if (cb.apb_rsp_i.pready) break;
      waits++;
      if (waits == ApbWaitLimit) begin
        fail($sformatf("APB %s of %h never completed", write ? "write" : "read", addr));
        break;
      end
    end
    rdata  = cb.apb_rsp_i.prdata;
    slverr = cb.apb_rsp_i.pslverr;
    if (log_on) log_data.push_back(rdata);

    // a chained access that follows at once overrides this drive
    cb.apb_req_o <= '0;
    apb_end = $realtime;
  endtask

  task automatic apb_checked(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                             output logic [31:0] rdata, input bit expect_err = 1'b0);
    bit          slverr;
    int unsigned waits;
    apb(write, addr, wdata, rdata, slverr, waits);
    if (waits != 0) fail($sformatf("APB access to %h took %0d wait states", addr, waits));
    if (slverr != expect_err) begin
      fail($sformatf("APB %s of %h gave PSLVERR %0d", write ? "write" : "read", addr, slverr));
    end
    if (write) note_write(addr, wdata);
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    logic [31:0] unused;
    apb_checked(1'b1, addr, data, unused);
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    apb_checked(1'b0, addr, '0, data);
  endtask

  // registers whose writes the host model follows
  function automatic void note_write(logic [15:0] addr, logic [31:0] data);
    if (addr == RegIrqEnable) irq_enable = data;
    if (addr >= QueueBase && int'(addr) < int'(QueueBase) + int'(QueueStride) * NumQueues) begin
      int unsigned queue = int'(16'(16'(addr - QueueBase) / QueueStride));
      logic [15:0] offset = 16'(addr - QueueBase) % QueueStride;
      if (offset == QCrSizeLog) cr_head[queue] = 0;
      if (offset == QCrHead) cr_head[queue] = int'(data[15:0]);
    end
  endfunction

  // access phases as the block samples them, for accesses timed on an event
  always @(posedge clk_i) begin
    if (apb_req_o.psel && apb_req_o.penable && apb_rsp_i.pready) begin
      apb_access_cycle = cycle;
      apb_access_addr  = apb_req_o.paddr;
      if (log_on) begin
        log_cycle.push_back(cycle);
        log_addr.push_back(apb_req_o.paddr);
      end
    end
  end

  function automatic void log_start();
    log_cycle.delete();
    log_addr.delete();
    log_data.delete();
    log_on = 1'b1;
  endfunction

  // the access phase of the last access is logged at the edge that ends it
  task automatic log_stop();
    @(cb);
    log_on = 1'b0;
    if (log_cycle.size() != log_data.size()) begin
      fail($sformatf("APB log holds %0d access phases and %0d data words", log_cycle.size(),
                     log_data.size()));
    end
  endtask

  // ===========================================================================
  // Register accesses timed on an event
  // ===========================================================================

  // The completion record's B is held once its W is taken, then released so
  // that it is taken `late` cycles before the access phase of the register
  // access. Past AccessLead - 1 the B is released at once and the access
  // waits. A read compares its data under the mask.
  task automatic cpl_meet(int unsigned queue, int unsigned ring_index, logic [15:0] addr,
                          logic [31:0] data, bit take, bit write = 1'b1,
                          logic [31:0] mask = '0, int unsigned late = 0);
    int unsigned     key = (queue << 16) | ring_index;
    ring_t           ring;
    logic [31:0]     seen;
    longint unsigned rise = irq_rise_cycle;
    int unsigned     wait_cycles = late > AccessLead - 1 ? late - (AccessLead - 1) : 0;
    meet_key   = key;
    meet_open  = 0;
    meet_armed = 1'b1;
    while (!cpl_written.exists(key)) @(cb);
    if (take) begin
      if (!find_ring(queue, ring)) fail($sformatf("queue %0d has no completion ring", queue));
      else while (cpl_taken[queue] <= ring_index) check_record(queue, ring);
    end
    meet_open = cycle + AccessLead - 1 + wait_cycles - late;
    repeat (wait_cycles) @(cb);
    apb_checked(write, addr, data, seen);
    while (!cpl_acked.exists(key)) @(cb);
    meet_armed = 1'b0;
    if (apb_access_addr != addr || apb_access_cycle != cpl_acked[key] + late) begin
      fail($sformatf("access to %h in cycle %0d, queue %0d record %0d acknowledged in cycle %0d",
                     addr, apb_access_cycle, queue, ring_index, cpl_acked[key]));
    end else begin
      $display("[%0d] MEET access to %h in cycle %0d, queue %0d record %0d acknowledged in cycle %0d",
               cycle, addr, apb_access_cycle, queue, ring_index, cpl_acked[key]);
    end
    if (!write && (seen & mask) != data) begin
      fail($sformatf("register %h reads %h, expected %h under mask %h", addr, seen, data, mask));
    end
    repeat (4) @(cb);
    if (irq_rise_cycle != rise) begin
      $display("[%0d] MEET irq_o rose in cycle %0d and is %0d now", cycle, irq_rise_cycle, cb.irq_i);
    end
  endtask

  // A doorbell, then a MOD_CFG write aimed at the cycle in which the last
  // doorbell's seed-table error reached the command processor, counted from
  // the doorbell. VALID reads one only if the write followed every error.
  longint unsigned seed_lead = 0;
  int unsigned     seed_met = 0;

  task automatic seed_meet(int unsigned queue, logic [15:0] tail, int unsigned index,
                           logic [31:0] cfg);
    logic [15:0]     cfg_addr = 16'h1000 + 16'(16 * index) + 16'h00C;
    longint unsigned count = seed_ded_count;
    longint unsigned bell;
    longint unsigned first;
    longint unsigned write_cycle = 0;
    logic [31:0]     unused;
    logic [31:0]     seen;
    bit              valid;
    reg_write(QueueBase + QueueStride * 16'(queue) + 16'h010, 32'(tail));
    bell = apb_access_cycle;
    if (seed_lead != 0) begin
      while (cycle + AccessLead < bell + seed_lead && seed_ded_count == count) @(cb);
      apb_checked(1'b1, cfg_addr, cfg, unused);
      write_cycle = apb_access_cycle;
    end
    while (seed_ded_count == count) @(cb);
    first = seed_ded_cycle;
    seed_lead = first - bell;
    if (write_cycle == first) seed_met++;
    repeat (32) @(cb);
    $display("[%0d] SEED error %0d cycles after the doorbell (%0d in all, last in cycle %0d), MOD_CFG written in cycle %0d",
             cycle, seed_lead, seed_ded_count - count, seed_ded_cycle, write_cycle);
    valid = write_cycle > seed_ded_cycle;
    reg_read(cfg_addr, seen);
    if (seen[16] != valid || (write_cycle != 0 && seen[12:0] != cfg[12:0])) begin
      fail($sformatf("MOD_CFG %0d reads %h, expected %h with VALID %0d", index, seen, cfg, valid));
    end
  endtask

  // Accesses issued between chain_start and chain_end run back to back. The
  // accesses of the chain are listed with their setup phases, and a gap
  // between them fails the case, because the checks of the chain rely on the
  // placement.
  function automatic void chain_start();
    apb_chain = 1'b1;
    log_start();
  endfunction

  task automatic chain_end();
    apb_chain = 1'b0;
    log_stop();
    foreach (log_cycle[i]) begin
      $display("[%0d] CHAIN access %0d to %h, setup phase in cycle %0d, read data %h", cycle, i,
               log_addr[i], log_cycle[i] - 1, log_data[i]);
      if (i > 0 && log_cycle[i] != log_cycle[i-1] + 2) begin
        fail($sformatf("chained access to %h in cycle %0d, %0d cycles after the access before it",
                       log_addr[i], log_cycle[i], log_cycle[i] - log_cycle[i-1]));
      end
    end
    if (log_cycle.size() == 0) fail("chain without an access");
  endtask

  // A write, then reads of one register back to back, the first `gap` idle
  // cycles after the write, until irq_o has risen and three more reads are
  // done. irq_o rises in the cycle after its IRQ_STATUS bit is first set, so
  // every read whose setup phase is in or after the cycle before the rise must
  // return new_value, and every earlier read old_value.
  localparam int unsigned EdgeTail = 3;

  task automatic irq_edge_rd(logic [15:0] write_addr, logic [31:0] write_data,
                             logic [15:0] addr, logic [31:0] old_value, logic [31:0] new_value,
                             int unsigned gap, longint unsigned limit);
    longint unsigned rise = irq_rise_cycle;
    longint unsigned start = cycle;
    longint unsigned set_cycle;
    longint unsigned setup;
    logic [31:0]     data;
    logic [31:0]     expected;
    int unsigned     tail = 0;
    bit              met = 1'b0;
    if (cb.irq_i) fail("irq_o high before the write that starts the reads");
    log_start();
    reg_write(write_addr, write_data);
    apb_chain = gap == 0;
    repeat (gap > 1 ? gap - 1 : 0) @(cb);
    while (tail < EdgeTail) begin
      reg_read(addr, data);
      apb_chain = 1'b1;
      if (irq_rise_cycle != rise) tail++;
      if (cycle > start + limit) break;
    end
    apb_chain = 1'b0;
    log_stop();
    if (irq_rise_cycle == rise) begin
      fail($sformatf("irq_o did not rise within %0d cycles of the write to %h", limit, write_addr));
      return;
    end

    set_cycle = irq_rise_cycle - 1;
    $display("[%0d] EDGE write to %h with access phase in cycle %0d, IRQ_STATUS bit set from cycle %0d (%0d cycles later), irq_o rose in cycle %0d",
             cycle, write_addr, log_cycle[0], set_cycle, set_cycle - log_cycle[0], irq_rise_cycle);
    for (int i = 1; i < log_cycle.size(); i++) begin
      setup = log_cycle[i] - 1;
      if (log_cycle[i] != log_cycle[i-1] + 2 + (i == 1 ? longint'(gap) : 0)) begin
        fail($sformatf("read %0d of %h in cycle %0d is not back to back with the access before it",
                       i, addr, log_cycle[i]));
      end
      expected = setup >= set_cycle ? new_value : old_value;
      if (setup + 6 >= set_cycle && setup <= set_cycle + 6) begin
        $display("[%0d] EDGE read of %h with setup phase in cycle %0d returned %h, expected %h",
                 cycle, addr, setup, log_data[i], expected);
      end
      if (log_data[i] != expected) begin
        fail($sformatf("register %h read with setup phase in cycle %0d returned %h, expected %h (IRQ_STATUS bit set from cycle %0d)",
                       addr, setup, log_data[i], expected, set_cycle));
      end
      if (setup == set_cycle) met = 1'b1;
    end
    if (log_cycle.size() < 2 || log_cycle[1] - 1 >= set_cycle) begin
      fail($sformatf("no read of %h before cycle %0d, in which the IRQ_STATUS bit was set", addr,
                     set_cycle));
    end
    $display("[%0d] EDGE %0d reads of %h, %0s with its setup phase in cycle %0d", cycle,
             log_cycle.size() - 1, addr, met ? "one" : "none", set_cycle);
  endtask

  // ===========================================================================
  // Accesses timed on the push of a fault record
  // ===========================================================================

  // Doorbells and reads queued for the next fault_meet, and by slot the
  // cycles from the first doorbell's access phase to the push of the first
  // record, in the order measured.
  bell_t           meet_bells[$];
  reg_check_t      meet_reads[$];
  longint          fault_leads[int unsigned][$];

  // access phase of the next access in `at`, or fails if that is too soon
  task automatic wait_access(longint at, string what);
    if (longint'(cycle) + longint'(AccessLead) > at) begin
      fail($sformatf("%s aimed at cycle %0d, too late in cycle %0d", what, at, cycle));
    end
    while (longint'(cycle) + longint'(AccessLead) < at) @(cb);
  endtask

  // The queued doorbells go out at their delays, the first record's push is
  // taken from irq_o (IRQ_STATUS.FAULT is set from the cycle after the push,
  // irq_o rises a cycle later) and its lead kept in `slot`. With a write or
  // queued reads, the write, then the reads back to back, start with the
  // access phase `offset` cycles after the push that slot `aim` predicts.
  // Each read compares its data under its mask. With `once`, irq_o must rise
  // exactly once and still be high at the end.
  //
  // Jobs at consecutive ring indices often alternate between two leads a
  // few cycles apart, so the prediction is the lead measured two doorbells
  // earlier, or with `common` the lead measured most often. A trial of kind 0
  // fails unless the push came in the predicted cycle. A trial of another
  // kind, whose accesses must leave the record queue as it is, is left
  // unchecked if it misses, and meet_need fails if no trial of the kind met.
  localparam int unsigned MeetTail = 8;

  int unsigned     meet_met[int unsigned];

  function automatic longint predicted_lead(int unsigned aim, bit common);
    int unsigned seen[longint];
    longint      best = fault_leads[aim][fault_leads[aim].size() - 2];
    if (!common) return best;
    foreach (fault_leads[aim][i]) begin
      seen[fault_leads[aim][i]] = (seen.exists(fault_leads[aim][i]) ? seen[fault_leads[aim][i]] : 0) + 1;
    end
    foreach (seen[lead]) if (seen[lead] > seen[best]) best = lead;
    return best;
  endfunction

  task automatic fault_meet(int unsigned aim, bit common, int unsigned slot, longint offset,
                            bit write, logic [15:0] write_addr, logic [31:0] write_data,
                            bit once, int unsigned kind, longint unsigned limit);
    int unsigned     rises = irq_rises.size();
    bit              check_once = once;
    bit              met;
    bit              timed = write || meet_reads.size() != 0;
    longint          base;
    longint          push;
    longint          setup;
    logic [31:0]     data;
    int unsigned     first_read = write ? 1 : 0;

    if (cb.irq_i) fail("irq_o high before the doorbells of a timed fault record");
    if (meet_bells.size() == 0) fail("timed fault record without a doorbell");
    if (timed && (!fault_leads.exists(aim) || fault_leads[aim].size() < 2)) begin
      fail($sformatf("fewer than two leads measured in slot %0d", aim));
      timed = 1'b0;
    end

    // doorbells in order of their delays
    meet_bells.sort(bell) with (bell.delay);
    foreach (meet_bells[i]) begin
      if (i > 0) wait_access(base + meet_bells[i].delay, "doorbell");
      reg_write(meet_bells[i].addr, meet_bells[i].data);
      if (i == 0) base = longint'(apb_access_cycle) - meet_bells[i].delay;
      $display("[%0d] MEET doorbell %h of %0d with access phase in cycle %0d, %0d cycles after the first",
               cycle, meet_bells[i].addr, meet_bells[i].data, apb_access_cycle,
               longint'(apb_access_cycle) - base);
      if (longint'(apb_access_cycle) != base + meet_bells[i].delay) begin
        fail($sformatf("doorbell %h in cycle %0d, placed for cycle %0d", meet_bells[i].addr,
                       apb_access_cycle, base + meet_bells[i].delay));
      end
    end

    // the write and the reads, back to back
    if (timed) begin
      log_start();
      wait_access(base + predicted_lead(aim, common) + offset, "timed access");
      if (write) reg_write(write_addr, write_data);
      apb_chain = write;
      foreach (meet_reads[i]) begin
        reg_read(meet_reads[i].addr, data);
        apb_chain = 1'b1;
      end
      apb_chain = 1'b0;
      log_stop();
    end

    // the push of the first record
    while (irq_rises.size() == rises && cycle < longint'(base) + limit) @(cb);
    if (irq_rises.size() == rises) begin
      fail($sformatf("no fault record within %0d cycles of the doorbell", limit));
      meet_bells.delete();
      meet_reads.delete();
      return;
    end
    repeat (MeetTail) @(cb);
    push = longint'(irq_rises[rises]) - 2;
    fault_leads[slot].push_back(push - base);
    $display("[%0d] MEET fault record pushed in cycle %0d, %0d cycles after the first doorbell, irq_o rose %0d times",
             cycle, push, push - base, irq_rises.size() - rises);
    met = timed && log_cycle.size() != 0 && longint'(log_cycle[0]) == push + offset;
    if (timed && !met) begin
      if (kind == 0) begin
        fail($sformatf("access to %h in cycle %0d, %0d cycles from the record pushed in cycle %0d, aimed at %0d",
                       write ? write_addr : meet_reads[0].addr, log_cycle[0],
                       longint'(log_cycle[0]) - push, push, offset));
      end else begin
        $display("[%0d] MEET trial of kind %0d missed: access in cycle %0d, %0d cycles from the push, aimed at %0d",
                 cycle, kind, log_cycle[0], longint'(log_cycle[0]) - push, offset);
        timed      = 1'b0;
        check_once = 1'b0;
      end
    end
    if (met) meet_met[kind] = (meet_met.exists(kind) ? meet_met[kind] : 0) + 1;
    if (check_once && (irq_rises.size() != rises + 1 || !cb.irq_i)) begin
      fail($sformatf("irq_o rose %0d times after the record pushed in cycle %0d and is %0d now",
                     irq_rises.size() - rises, push, cb.irq_i));
    end

    if (timed && log_cycle.size() != 0) begin
      foreach (log_cycle[i]) begin
        if (i > 0 && log_cycle[i] != log_cycle[i-1] + 2) begin
          fail($sformatf("timed access %0d in cycle %0d, %0d cycles after the access before it", i,
                         log_cycle[i], log_cycle[i] - log_cycle[i-1]));
        end
      end
      if (write) begin
        $display("[%0d] MEET write of %h to %h with access phase in cycle %0d, push + %0d", cycle,
                 write_data, write_addr, log_cycle[0], longint'(log_cycle[0]) - push);
      end
      foreach (meet_reads[i]) begin
        if (first_read + i >= log_cycle.size()) break;
        setup = longint'(log_cycle[first_read + i]) - 1;
        data  = log_data[first_read + i];
        $display("[%0d] MEET read of %h with setup phase in cycle %0d (push + %0d) returned %h, expected %h under mask %h",
                 cycle, meet_reads[i].addr, setup, setup - push, data, meet_reads[i].value,
                 meet_reads[i].mask);
        if ((data & meet_reads[i].mask) != meet_reads[i].value) begin
          fail($sformatf("register %h read with setup phase in cycle %0d (push + %0d) returned %h, expected %h under mask %h",
                         meet_reads[i].addr, setup, setup - push, data, meet_reads[i].value,
                         meet_reads[i].mask));
        end
      end
    end
    meet_bells.delete();
    meet_reads.delete();
  endtask

  // ===========================================================================
  // Responses placed by their gates
  // ===========================================================================

  // A sweep point places the first handshakes of two gated responses at
  // fixed gaps from the last R beat of a reference burst. Each trial aims at
  // the first point not yet placed. Two responses held on one channel of one
  // port cannot overlap, so a trial whose gates share one spares the point
  // for the next trial.
  localparam longint GateLead = 4;

  typedef struct {
    longint first;
    longint second;
  } sweep_point_t;

  sweep_point_t sweep_points[$];
  addr_t        sweep_addr[3];
  bit           sweep_aimed = 1'b0;
  int unsigned  sweep_placed = 0;
  int unsigned  sweep_spared = 0;

  function automatic bit gate_waiting(addr_t addr);
    return gate_held.exists(addr) && gate_held[addr] != 0;
  endfunction

  function automatic int unsigned gated_reads();
    int unsigned held = 0;
    foreach (gate_held[addr]) if (gate_read[addr]) held += gate_held[addr];
    return held;
  endfunction

  function automatic bit gates_share_channel();
    for (int i = 0; i < 3; i++) begin
      for (int j = i + 1; j < 3; j++) begin
        if (gate_read[sweep_addr[i]] == gate_read[sweep_addr[j]]
            && gate_port[sweep_addr[i]] == gate_port[sweep_addr[j]]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic sweep_open(addr_t reference, addr_t first, addr_t second);
    sweep_point_t point = '{first: 0, second: 0};
    longint       delay[3];
    longint       low;
    sweep_addr = '{reference, first, second};
    foreach (sweep_addr[i]) begin
      if (!gate_waiting(sweep_addr[i])) begin
        fail($sformatf("no response held at the gate of the burst at %h", sweep_addr[i]));
        sweep_aimed = 1'b0;
        return;
      end
    end
    if (sweep_points.size() != 0) point = sweep_points[0];
    sweep_aimed = sweep_points.size() != 0 && !gates_share_channel();

    // the beats of the reference burst follow its gate back to back
    delay[0] = 0;
    delay[1] = longint'(gate_beats[reference]) - 1 + point.first;
    delay[2] = longint'(gate_beats[reference]) - 1 + point.second;
    low = delay[0];
    foreach (delay[i]) if (delay[i] < low) low = delay[i];
    foreach (sweep_addr[i]) begin
      gate_open_at[sweep_addr[i]] = cycle + longint'(GateLead) + delay[i] - low;
    end
    $display("[%0d] SWEEP gates opened for %0d and %0d cycles from the last beat at %h (ports %0d, %0d, %0d)%s",
             cycle, point.first, point.second, reference, gate_port[reference], gate_port[first],
             gate_port[second], sweep_aimed ? "" : ", spared");
  endtask

  task automatic sweep_check();
    longint gap[2];
    foreach (sweep_addr[i]) begin
      if (gate_open_at.exists(sweep_addr[i])) begin
        fail($sformatf("gate of the burst at %h has not let its response through", sweep_addr[i]));
        return;
      end
    end
    gap[0] = longint'(gate_first[sweep_addr[1]]) - longint'(gate_last[sweep_addr[0]]);
    gap[1] = longint'(gate_first[sweep_addr[2]]) - longint'(gate_last[sweep_addr[0]]);
    $display("[%0d] SWEEP responses at %h and %h first taken %0d and %0d cycles from the last beat at %h in cycle %0d",
             cycle, sweep_addr[1], sweep_addr[2], gap[0], gap[1], sweep_addr[0],
             gate_last[sweep_addr[0]]);
    if (!sweep_aimed) begin
      sweep_spared++;
      return;
    end
    if (gap[0] != sweep_points[0].first || gap[1] != sweep_points[0].second) begin
      fail($sformatf("responses placed %0d and %0d cycles from the reference, aimed at %0d and %0d",
                     gap[0], gap[1], sweep_points[0].first, sweep_points[0].second));
      return;
    end
    sweep_placed++;
    void'(sweep_points.pop_front());
  endtask

  // ===========================================================================
  // Resets
  // ===========================================================================

  // assert mid-cycle, release mid-cycle, return at the first edge after release
  task automatic reset_pulse(int unsigned hold);
    @(negedge clk_i);
    rst_no = 1'b0;
    clear_software_state();
    repeat (hold) @(negedge clk_i);
    rst_no = 1'b1;
    @(cb);
  endtask

  function automatic void clear_software_state();
    irq_enable = '0;
    cpl_writes.delete();
    held_b.delete();
    cpl_written.delete();
    cpl_acked.delete();
    r_seen.delete();
    ar_taken.delete();
    aw_seen.delete();
    aw_count.delete();
    b_done.delete();
    for (int q = 0; q < NumQueues; q++) begin
      cr_head[q] = 0;
      cpl_taken[q] = 0;
      cpl_pending[q] = 1'b0;
    end
  endfunction

  task automatic read_in_reset(int unsigned hold, logic [15:0] addr, logic [31:0] value,
                               logic [31:0] mask);
    logic [31:0] data;
    bit          slverr;
    int unsigned waits;
    @(negedge clk_i);
    rst_no = 1'b0;
    clear_software_state();
    fork
      apb(1'b0, addr, '0, data, slverr, waits);
      begin
        repeat (hold) @(negedge clk_i);
        rst_no = 1'b1;
      end
    join
    if (waits == 0) fail("APB read started inside reset completed without wait states");
    if (slverr || (data & mask) != value) begin
      fail($sformatf("APB read of %h across reset gave %h (PSLVERR %0d), expected %h", addr, data,
                     slverr, value));
    end
  endtask

  // ===========================================================================
  // Completions and fault records
  // ===========================================================================

  function automatic bit completions_done();
    for (int q = 0; q < NumQueues; q++) begin
      if (cpl_taken[q] < cpl_exp[q].size()) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic take_completions(int unsigned queue);
    logic [31:0] tail;
    ring_t       ring;
    bit          found = 1'b0;
    foreach (cpl_rings[i]) begin
      if (cpl_rings[i].queue == queue) begin
        ring  = cpl_rings[i];
        found = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf("queue %0d has completions but no ring", queue));
      return;
    end
    reg_read(QueueBase + QueueStride * 16'(queue) + QCrTail, tail);
    if (cr_head[queue] == int'(tail[15:0])) return;
    while (cr_head[queue] != int'(tail[15:0])) check_record(queue, ring);
    reg_write(QueueBase + QueueStride * 16'(queue) + QCrHead, 32'(cr_head[queue]));
  endtask

  // the record at the software head against the next expected one
  task automatic check_record(int unsigned queue, ring_t ring);
    addr_t    addr = ring.base + addr_t'(64 * int'(cr_head[queue] % (32'd1 << ring.size_log)));
    beat_t    rec = mem_read(addr);
    int unsigned key;
    if (cpl_taken[queue] >= cpl_exp[queue].size()) begin
      fail($sformatf("queue %0d: unexpected completion %s", queue, cpl_text(rec)));
    end else begin
      cpl_exp_t expected = cpl_exp[queue][cpl_taken[queue]];
      if (!cpl_matches(expected, rec)) begin
        fail($sformatf("queue %0d completion %0d: seen %s; expected %s", queue,
                       cpl_taken[queue], cpl_text(rec), cpl_text(expected.data)));
        for (int w = 0; w < BeatWords; w++) begin
          if ((rec[32*w +: 32] & expected.mask[32*w +: 32])
              != (expected.data[32*w +: 32] & expected.mask[32*w +: 32])) begin
            $display("    word %0d seen %h expected %h mask %h", w, rec[32*w +: 32],
                     expected.data[32*w +: 32], expected.mask[32*w +: 32]);
          end
        end
      end
    end
    key = (queue << 16) | int'(rec[47:32]);
    if (!cpl_writes.exists(key) || cpl_writes[key] != 1) begin
      fail($sformatf("queue %0d ring index %0d: completion entry written %0d times", queue,
                     rec[47:32], cpl_writes.exists(key) ? cpl_writes[key] : 0));
    end
    $display("[%0d] queue %0d completion: %s", cycle, queue, cpl_text(rec));
    cpl_taken[queue]++;
    cr_head[queue] = (cr_head[queue] + 1) & 32'hFFFF;
  endtask

  function automatic bit find_ring(int unsigned queue, output ring_t ring);
    foreach (cpl_rings[i]) begin
      if (cpl_rings[i].queue == queue) begin
        ring = cpl_rings[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic run_completions();
    logic [31:0] status;
    bit          first = 1'b1;
    while (!completions_done()) begin
      if (!first) begin
        if (irq_mode) begin
          while (!cb.irq_i) @(cb);
          reg_read(RegIrqStatus, status);
          reg_write(RegIrqStatus, status & 32'h0000_FFFF);
        end else begin
          repeat (PollGap) @(cb);
        end
      end
      first = 1'b0;
      for (int q = 0; q < NumQueues; q++) begin
        if (cpl_taken[q] < cpl_exp[q].size()) take_completions(q);
      end
    end

    // the last records may have been swept before their interrupt was taken
    if (irq_mode) begin
      reg_read(RegIrqStatus, status);
      reg_write(RegIrqStatus, status & 32'h0000_FFFF);
    end
  endtask

  task automatic pop_faults();
    logic [31:0] count;
    reg_read(RegFaultCount, count);
    repeat (int'(count[5:0])) begin
      fault_t      rec;
      logic [31:0] word;
      bit          matched = 1'b0;
      for (int w = 0; w < 5; w++) begin
        reg_read(RegFaultRec0 + 16'(4 * w), word);
        rec[32*w +: 32] = word;
      end
      foreach (fault_exp[i]) begin
        if (!fault_exp[i].matched && fault_matches(fault_exp[i], rec)) begin
          fault_exp[i].matched = 1'b1;
          matched = 1'b1;
          break;
        end
      end
      if (!matched) fail($sformatf("unexpected fault record: %s", fault_text(rec)));
      else $display("[%0d] fault record: %s", cycle, fault_text(rec));
      reg_write(RegFaultPop, 32'h0);
    end
  endtask

  task automatic faults_done();
    int unsigned waited = 0;
    bit          pending;
    forever begin
      pending = 1'b0;
      foreach (fault_exp[i]) pending |= !fault_exp[i].matched;
      if (!pending || waited >= FaultWait) break;
      repeat (PollGap) @(cb);
      waited += PollGap;
      pop_faults();
    end
    foreach (fault_exp[i]) begin
      if (!fault_exp[i].matched) begin
        fail($sformatf("fault record never seen: %s", fault_text(fault_exp[i].data)));
      end
    end
  endtask

  // ===========================================================================
  // Timing, abort and fault-injection helpers
  // ===========================================================================

  task automatic wait_cpl_written(int unsigned queue, int unsigned ring);
    while (!cpl_written.exists((queue << 16) | ring)) @(cb);
  endtask

  // throughput of one job beside other traffic against the same job alone
  function automatic void check_rate(int unsigned solo, int unsigned shared, int unsigned min_pct,
                                     longint unsigned work);
    real solo_rate;
    real shared_rate;
    if (!spans.exists(solo) || !spans.exists(shared) || spans[solo] == 0 || spans[shared] == 0) begin
      fail("rate check without both spans");
      return;
    end
    solo_rate   = real'(work) / real'(spans[solo]);
    shared_rate = real'(work) / real'(spans[shared]);
    $display("[%0d] RATE alone: %0d cycles, %0.2f butterflies per cycle", cycle, spans[solo],
             solo_rate);
    $display("[%0d] RATE shared: %0d cycles, %0.2f butterflies per cycle, %0.1f%% of alone (target %0d%%)",
             cycle, spans[shared], shared_rate, 100.0 * shared_rate / solo_rate, min_pct);
    if (100.0 * shared_rate < real'(min_pct) * solo_rate) begin
      fail($sformatf("shared rate %0.1f%% of the rate alone, below %0d%%",
                     100.0 * shared_rate / solo_rate, min_pct));
    end
  endfunction

  function automatic void show_waits();
    string client_names[NumClients] = '{"NTT", "VMU", "AUT", "BCU"};
    $display("[%0d] WAIT longest transfer beat wait in the %s window: store read %0d, load write %0d cycles",
             cycle, client_names[window_client], max_store_wait, max_load_wait);
  endfunction

  // longest waits of each side against its bound in unblocked cycles
  function automatic void check_waits(int unsigned store_bound, int unsigned load_bound);
    if (!ntt_seen) begin
      fail($sformatf("no grant of compute client %0d after unit_arm, so no wait was measured",
                     window_client));
      return;
    end
    show_waits();
    $display("[%0d] WAIT bounds: store read %0d, load write %0d cycles", cycle, store_bound,
             load_bound);
    if (max_store_wait > store_bound) begin
      fail($sformatf("a store read beat waited %0d cycles, bound %0d", max_store_wait,
                     store_bound));
    end
    if (max_load_wait > load_bound) begin
      fail($sformatf("a load write beat waited %0d cycles, bound %0d", max_load_wait,
                     load_bound));
    end
    ntt_armed = 1'b0;
  endfunction

  // butterflies per cycle over the NTT window, with the traffic of the watch
  // beside it and the longest transfer beat waits
  function automatic void check_ntt_rate(longint unsigned work, int unsigned min_pct);
    longint unsigned span;
    real             rate;
    real             load_rate;
    real             store_rate;
    if (!ntt_seen) begin
      fail("NTT rate without an NTT grant after ntt_arm");
      return;
    end
    span       = ntt_last - ntt_first + 1;
    rate       = real'(work) / real'(span);
    load_rate  = 64.0 * real'(ntt_rd_last - ntt_rd_first) / real'(span);
    store_rate = 64.0 * real'(ntt_wr_last - ntt_wr_first) / real'(span);
    $display("[%0d] RATE NTT: %0d butterflies in %0d cycles, %0.2f per cycle, %0.1f%% of 64 (target %0d%%)",
             cycle, work, span, rate, 100.0 * rate / 64.0, min_pct);
    $display("[%0d] RATE beside the NTT (watch %0d): load %0.1f B/cycle, store %0.1f B/cycle",
             cycle, ntt_watch, load_rate, store_rate);
    show_waits();
    if (100.0 * rate < 64.0 * real'(min_pct)) begin
      fail($sformatf("NTT rate %0.1f%% of 64 butterflies per cycle, below %0d%%", 100.0 * rate / 64.0,
                     min_pct));
    end
    ntt_armed = 1'b0;
  endfunction

  // no new AR or AW of the job later than the bound after its error, and
  // no W beat with data presented after that
  function automatic void check_abort(int unsigned index);
    watch_t w = watches[index];
    if (!w.used || !w.err_seen) begin
      fail($sformatf("watch %0d saw no error, so the abort bound was not measured", index));
      return;
    end
    if (w.late_seen) begin
      $display("[%0d] ABORT watch %0d: last new AR or AW %0d cycles after the error (bound %0d)",
               cycle, index, w.last_new - w.err_cycle, AbortBound);
    end else if (w.any_seen) begin
      $display("[%0d] ABORT watch %0d: last new AR or AW %0d cycles before the error (bound %0d)",
               cycle, index, w.err_cycle - w.last_any, AbortBound);
    end else begin
      $display("[%0d] ABORT watch %0d: no AR or AW of the job seen", cycle, index);
    end
    $display("[%0d] ABORT watch %0d: %0d error beats; before the error %0d AR and %0d AW taken, after it %0d AR, %0d AW and %0d W beats with WSTRB zero",
             cycle, index, w.err_beats, w.all_ar - w.done_ar, w.all_aw - w.done_aw, w.done_ar,
             w.done_aw, w.zero_w);
    if (w.late_seen && w.last_new > w.err_cycle + longint'(AbortBound)) begin
      fail($sformatf("watch %0d: new AR or AW %0d cycles after the error", index,
                     w.last_new - w.err_cycle));
    end
    if (w.late_w != 0) begin
      fail($sformatf("watch %0d: %0d W beats with data presented past the abort bound", index,
                     w.late_w));
    end
  endfunction

  function automatic void show_traffic(int unsigned index, bit need_both);
    watch_t          w = watches[index];
    longint unsigned span = cycle - w.snap_cycle;
    longint unsigned rd = w.rd_beats - w.snap_rd;
    longint unsigned wr = w.wr_beats - w.snap_wr;
    if (span == 0) span = 1;
    $display("[%0d] TRAFFIC watch %0d over %0d cycles: %0d read beats (%0.1f B/cycle), %0d write beats (%0.1f B/cycle)",
             cycle, index, span, rd, 64.0 * real'(rd) / real'(span), wr,
             64.0 * real'(wr) / real'(span));
    if (wr == 0 || (need_both && rd == 0)) fail($sformatf("watch %0d had no traffic beside the job", index));
  endfunction

  // R beats of the busy range per port over the cycles from its first to its last beat
  function automatic void show_busy(int unsigned min_pct);
    longint unsigned span = busy_last - busy_first + 1;
    longint unsigned total = 0;
    string           ports = "";
    real             mean;
    foreach (busy_beats[p]) begin
      total += busy_beats[p];
      ports = {ports, $sformatf(" %0.1f%%", 100.0 * real'(busy_beats[p]) / real'(span))};
    end
    if (total == 0) begin
      fail("no R beat in the busy range");
      return;
    end
    mean = 100.0 * real'(total) / real'(AxiPorts * span);
    $display("[%0d] BUSY read ports over %0d cycles:%s, mean %0.1f%% (%0d beats, target %0d%%)",
             cycle, span, ports, mean, total, min_pct);
    show_breakdown();
    if (mean < real'(min_pct)) begin
      fail($sformatf("read ports busy %0.1f%% of cycles, below %0d%%", mean, min_pct));
    end
  endfunction

  // cycles from each AR to the last beat of its burst, over `count` bursts
  // of 1 KiB from `addr`, checked against a bound
  function automatic void show_latency(addr_t addr, int unsigned count, int unsigned bound);
    longint unsigned worst = 0;
    longint unsigned total = 0;
    int unsigned     seen = 0;
    for (int unsigned i = 0; i < count; i++) begin
      addr_t burst = addr + addr_t'(1024 * i);
      addr_t last  = burst + addr_t'(15 * 64);
      if (!ar_taken.exists(burst) || !r_seen.exists(last)) continue;
      seen++;
      total += r_seen[last] - ar_taken[burst];
      if (r_seen[last] - ar_taken[burst] > worst) worst = r_seen[last] - ar_taken[burst];
    end
    if (seen == 0) begin
      fail($sformatf("no burst read at %h", addr));
      return;
    end
    $display("[%0d] LATENCY %0d bursts at %h: AR to last beat mean %0d, worst %0d cycles (bound %0d)",
             cycle, seen, addr, total / seen, worst, bound);
    if (worst > bound) fail($sformatf("read latency %0d above %0d at %h", worst, bound, addr));
  endfunction

  // per port and in total, percent of the cycles counted in each class
  function automatic void show_breakdown();
    string           names[NumPerf] = '{"beat", "skid-full", "issuing", "ar-wait", "window",
                                        "ring", "slots", "tracker", "pipeline", "stream-idle"};
    string           vnames[NumVmuPerf] = '{"reads", "key-wait", "grant-refused", "credit"};
    longint unsigned sum[NumPerf] = '{default: 0};
    longint unsigned cycles = 0;
    string           line;
    for (int c = 0; c < NumPerf; c++) cycles += perf_snap[0][c];
    if (cycles == 0) cycles = 1;
    $display("[%0d] PERF read-port cycles by class over %0d cycles (R idle classed by the issue state of that cycle)",
             cycle, cycles);
    line = $sformatf("%-12s", "class");
    for (int p = 0; p < AxiPorts; p++) line = {line, $sformatf(" %8s", $sformatf("port%0d", p))};
    $display("[%0d] PERF %s    total", cycle, line);
    for (int c = 0; c < NumPerf; c++) begin
      line = $sformatf("%-12s", names[c]);
      for (int p = 0; p < AxiPorts; p++) begin
        sum[c] += perf_snap[p][c];
        line = {line, $sformatf(" %7.1f%%", 100.0 * real'(perf_snap[p][c]) / real'(cycles))};
      end
      $display("[%0d] PERF %s %7.1f%%", cycle, line,
               100.0 * real'(sum[c]) / real'(AxiPorts * cycles));
    end
    line = "";
    for (int v = 0; v < NumVmuPerf; v++) begin
      line = {line, $sformatf(" %s %0.1f%%", vnames[v], 100.0 * real'(vmu_snap[v]) / real'(cycles))};
    end
    $display("[%0d] PERF vector unit key inner product:%s", cycle, line);
    cycles = key_stop_snap[KeyStreamCycles] == 0 ? 1 : key_stop_snap[KeyStreamCycles];
    $display("[%0d] PERF key stream over %0d cycles: ring full %0.1f%%, landing slots full %0.1f%%, every port window full %0.1f%%, %0d or more bursts past the landed count %0.1f%% (peak %0d)",
             cycle, key_stop_snap[KeyStreamCycles],
             100.0 * real'(key_stop_snap[KeyStopRing]) / real'(cycles),
             100.0 * real'(key_stop_snap[KeyStopSlots]) / real'(cycles),
             100.0 * real'(key_stop_snap[KeyStopWindows]) / real'(cycles), KeyLagMark,
             100.0 * real'(key_stop_snap[KeyLagPastMark]) / real'(cycles), key_lag_snap);
  endfunction

  // every burst in [low, high) taken exactly once, count bursts in all
  function automatic void check_write_once(addr_t low, addr_t high, int unsigned count);
    int unsigned seen = 0;
    foreach (aw_count[addr]) begin
      if (addr < low || addr >= high) continue;
      seen++;
      if (aw_count[addr] != 1) fail($sformatf("burst at %h written %0d times", addr, aw_count[addr]));
    end
    if (seen != count) fail($sformatf("%0d bursts written in %h..%h, expected %0d", seen, low, high, count));
    else $display("[%0d] %0d bursts in %h..%h each written once", cycle, seen, low, high);
  endfunction

  // region-relative word of the region at page, flipped by mask
  task automatic poke_spad(int unsigned page, logic [RelAddrW-1:0] rel, logic [CodeW-1:0] mask);
    int unsigned row = page * PageRows + int'(rel[RelAddrW-1:7]);
    int unsigned bank = int'(vz_skew_bank(rel));
    spad_poke = '{valid: 1'b1, bank: bank, row: row, mask: mask};
    while (spad_poke.valid) @(cb);
    $display("[%0d] scratchpad word %0d of page %0d (bank %0d row %0d) flipped by %h", cycle, rel,
             page, bank, row, mask);
  endtask

  // First error of either probed unit once armed: it came from the forced
  // unit alone, both units were busy then, and neither unit reads the
  // scratchpad past the abort bound.
  function automatic void check_unit_abort(int unsigned bound, int unsigned forced);
    if (ProbesPresent != '1) begin
      fail("a compute-unit probe is not in this testbench build");
      return;
    end
    if (forced >= NumProbes) begin
      fail($sformatf("probe %0d is not in this testbench build", forced));
      return;
    end
    if (!abort_seen) begin
      fail("no compute-unit error seen, so the abort bound was not measured");
      return;
    end
    $display("[%0d] UNIT ABORT first error event in cycle %0d from probes %b, forced probe %0d",
             cycle, abort_cycle, abort_units, forced);
    if (abort_units != (NumProbes'(1) << forced)) begin
      fail($sformatf("first error event from probes %b, expected probe %0d alone", abort_units,
                     forced));
    end
    for (int u = 0; u < NumProbes; u++) begin
      probe_t p = probes[u];
      $display("[%0d] UNIT ABORT probe %0d: busy at the error %0d, last read %0d cycles after it, busy released %0s%0d cycles after it",
               cycle, u, p.busy_at_err, p.last_rd > abort_cycle ? p.last_rd - abort_cycle : 0,
               p.busy_fell ? "" : "never, now ", p.busy_fell ? p.busy_fall - abort_cycle
                                                             : cycle - abort_cycle);
      if (!p.busy_at_err) fail($sformatf("probe %0d was not busy at the error", u));
      if (p.late_rd != 0) begin
        fail($sformatf("probe %0d: %0d scratchpad reads past the bound, the last %0d cycles after the error",
                       u, p.late_rd, p.last_late_rd - abort_cycle));
      end
      if (!p.busy_fell) fail($sformatf("probe %0d still busy with the aborted job", u));
    end
    if (bound != AbortBound) fail($sformatf("abort bound %0d requested, testbench bound %0d", bound, AbortBound));
  endfunction

  // ===========================================================================
  // End of test
  // ===========================================================================

  // a memory-side injection that never met its burst or beat tested nothing
  function automatic void check_injections();
    foreach (injects[i]) begin
      if (injects[i].fired == 0) begin
        fail($sformatf("injection %0d (%s at %h) never fired", i, injects[i].kind.name(),
                       injects[i].addr));
      end
    end
  endfunction

  task automatic compare_memory();
    int unsigned shown = 0;
    int unsigned bad = 0;
    foreach (exp_mem[key]) begin
      beat_t seen = mem.exists(key) ? mem[key] : '0;
      beat_t mask = exp_mask[key];
      if ((seen & mask) != (exp_mem[key] & mask)) begin
        bad++;
        if (shown < 8) begin
          for (int w = 0; w < BeatWords; w++) begin
            if ((seen[32*w +: 32] & mask[32*w +: 32]) != (exp_mem[key][32*w +: 32] & mask[32*w +: 32])) begin
              $display("    memory %h word %0d seen %h expected %h", {key, 6'b0}, w,
                       seen[32*w +: 32], exp_mem[key][32*w +: 32]);
              shown++;
              break;
            end
          end
        end
      end
    end
    if (bad != 0) fail($sformatf("%0d of %0d compared beats differ from the model", bad, exp_mem.size()));
    else $display("[%0d] memory: %0d beats match the model", cycle, exp_mem.size());
  endtask

  // ===========================================================================
  // Port checker results
  // ===========================================================================

  function automatic void check_ready_exits(int unsigned exits);
    for (int p = 0; p < AxiPorts; p++) begin
      $display("[%0d] READY port %0d: %0d reset exits, BREADY low in the first cycle after %0d, RREADY after %0d",
               cycle, p, axi_exits[p], axi_late_bready[p], axi_late_rready[p]);
      if (axi_exits[p] < exits) begin
        fail($sformatf("port %0d left reset %0d times, expected at least %0d", p, axi_exits[p],
                       exits));
      end
    end
  endfunction

  // peak outstanding reads and writes on the busiest port, and stalled
  // cycles of AR, AW and W summed over the ports
  function automatic void check_axi_seen(int unsigned reads, int unsigned writes,
                                         longint unsigned stalls);
    int unsigned     rd_peak = 0;
    int unsigned     wr_peak = 0;
    longint unsigned stalled[3] = '{default: 0};
    string           channel[3] = '{"AR", "AW", "W"};
    for (int p = 0; p < AxiPorts; p++) begin
      if (axi_rd_peak[p] > rd_peak) rd_peak = axi_rd_peak[p];
      if (axi_wr_peak[p] > wr_peak) wr_peak = axi_wr_peak[p];
      for (int c = 0; c < 3; c++) stalled[c] += axi_stalls[p][c];
    end
    $display("[%0d] AXI peak %0d reads and %0d writes outstanding on one port, stalled cycles AR %0d AW %0d W %0d",
             cycle, rd_peak, wr_peak, stalled[0], stalled[1], stalled[2]);
    if (rd_peak < reads) fail($sformatf("peak of %0d reads outstanding, expected %0d", rd_peak, reads));
    if (wr_peak < writes) begin
      fail($sformatf("peak of %0d writes outstanding, expected %0d", wr_peak, writes));
    end
    for (int c = 0; c < 3; c++) begin
      if (stalled[c] < stalls) begin
        fail($sformatf("only %0d stalled %s cycles, expected %0d", stalled[c], channel[c], stalls));
      end
    end
  endfunction

  // ===========================================================================
  // Script interpreter
  // ===========================================================================

  task automatic run_script(string path);
    int          fd;
    string       line;
    string       word;
    int unsigned lineno = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(fd)) begin
      if ($fgets(line, fd) == 0) break;
      lineno++;
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s", word));
      if (word == "end") break;
      run_line(word, line);
    end
    $fclose(fd);
  endtask

  task automatic run_line(string word, string line);
    string           cmd;
    logic [63:0]     a;
    logic [63:0]     b;
    logic [63:0]     c;
    logic [63:0]     d;
    logic [63:0]     e;
    logic [31:0]     data;
    beat_t           beat_data;
    beat_t           beat_mask;
    fault_t          fault_data;
    fault_t          fault_mask;
    int unsigned     polls;
    case (word)
      "timeout": begin
        void'($sscanf(line, "%s %h", cmd, a));
        timeout_cycles = a;
      end
      "spad_rows": begin
        void'($sscanf(line, "%s %h", cmd, a));
        if (a != 64'(TbCfg.SpadRows)) begin
          fail($sformatf("case needs %0d scratchpad rows, the testbench was built with %0d", a,
                         TbCfg.SpadRows));
          test_done = 1'b1;
        end
      end
      "ntt_arm", "unit_arm": begin
        // unit_arm names the compute client first
        if (word == "unit_arm") begin
          void'($sscanf(line, "%s %h %h", cmd, b, a));
        end else begin
          void'($sscanf(line, "%s %h", cmd, a));
          b = '0;
        end
        if (b >= 64'(NumClients)) fail($sformatf("no compute client %0d", b));
        window_client  = int'(b);
        ntt_armed      = 1'b1;
        ntt_seen       = 1'b0;
        ntt_watch      = int'(a);
        max_store_wait = 0;
        max_load_wait  = 0;
      end
      "ntt_rate": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        check_ntt_rate(a, int'(b));
      end
      "ntt_waits": begin
        show_waits();
        ntt_armed = 1'b0;
      end
      "waits_max": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        check_waits(int'(a), int'(b));
      end
      "rlat": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        if (rlat_fixed == 0) begin
          rlat_min = int'(a);
          rlat_max = int'(b);
        end
      end
      "blat": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        blat_min = int'(a);
        blat_max = int'(b);
      end
      "bp": begin
        void'($sscanf(line, "%s %h %h %h %h %h", cmd, a, b, c, d, e));
        bp_ar = int'(a);
        bp_r  = int'(b);
        bp_aw = int'(c);
        bp_w  = int'(d);
        bp_b  = int'(e);
      end
      "irq": begin
        void'($sscanf(line, "%s %h", cmd, a));
        irq_mode = a[0];
      end
      "wrange": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        write_ranges.push_back('{low: addr_t'(a), high: addr_t'(b)});
      end
      "crring": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        cpl_rings.push_back('{queue: int'(a), base: addr_t'(b), size_log: int'(c)});
      end
      "store": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        store_q[addr_t'(a)] = b[31:0];
      end
      "cplexp": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, beat_data, beat_mask));
        cpl_exp[a[3:0]].push_back('{data: beat_data, mask: beat_mask, has_alt: 1'b0,
                                    alt_data: '0, alt_mask: '0});
      end
      // a second accepted record for ring position b of queue a
      "cplor": begin
        int       queue;
        int       position;
        cpl_exp_t entry;
        void'($sscanf(line, "%s %h %h %h %h", cmd, a, b, beat_data, beat_mask));
        queue    = int'(a[3:0]);
        position = int'(b);
        if (position >= cpl_exp[queue].size()) begin
          fail($sformatf("cplor for queue %0d position %0d without its record", queue, position));
        end else begin
          entry          = cpl_exp[queue][position];
          entry.has_alt  = 1'b1;
          entry.alt_data = beat_data;
          entry.alt_mask = beat_mask;
          cpl_exp[queue][position] = entry;
        end
      end
      "faultexp": begin
        void'($sscanf(line, "%s %h %h", cmd, fault_data, fault_mask));
        fault_exp.push_back('{data: fault_data, mask: fault_mask, matched: 1'b0, has_alt: 1'b0,
                              alt_data: '0, alt_mask: '0});
      end
      // a second accepted form of expected fault record a
      "faultor": begin
        int         position;
        fault_exp_t entry;
        void'($sscanf(line, "%s %h %h %h", cmd, a, fault_data, fault_mask));
        position = int'(a);
        if (position >= fault_exp.size()) begin
          fail($sformatf("faultor for record %0d without its record", position));
        end else begin
          entry          = fault_exp[position];
          entry.has_alt  = 1'b1;
          entry.alt_data = fault_data;
          entry.alt_mask = fault_mask;
          fault_exp[position] = entry;
        end
      end
      // WREADY of every port low from now on for a number of cycles
      "whold": begin
        void'($sscanf(line, "%s %h", cmd, a));
        w_hold_until = cycle + a;
        $display("[%0d] WREADY held low on every port for %0d cycles", cycle, a);
      end
      "flip": begin
        void'($sscanf(line, "%s %h %h %h %h", cmd, a, b, c, d));
        injects.push_back('{kind: InjFlip, addr: addr_t'(a), addr_high: '0, word: int'(b), bitpos: int'(c),
                            count: int'(d), resp: AxiRespOkay, fired: 0, cycles: 0, release_at: 0});
      end
      "bhold", "awhold", "rhold", "bdefer", "rgate", "bgate": begin
        inj_kind_e kind;
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        case (word)
          "bhold":  kind = InjBHold;
          "awhold": kind = InjAwHold;
          "rhold":  kind = InjRHold;
          "rgate":  kind = InjRGate;
          "bgate":  kind = InjBGate;
          default:  kind = InjBDefer;
        endcase
        injects.push_back('{kind: kind, addr: addr_t'(a),
                            addr_high: '0, word: 0, bitpos: 0, count: int'(c), resp: AxiRespOkay, fired: 0,
                            cycles: int'(b), release_at: 0});
      end
      "rerr_range": begin
        void'($sscanf(line, "%s %h %h %h %h", cmd, a, b, c, d));
        injects.push_back('{kind: InjReadErr, addr: addr_t'(a), addr_high: addr_t'(b), word: 0,
                            bitpos: 0, count: int'(d), resp: c[1:0], fired: 0, cycles: 0,
                            release_at: 0});
      end
      "readyhold": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        injects.push_back('{kind: InjReadyHold, addr: addr_t'(a), addr_high: '0, word: 0,
                            bitpos: 0, count: int'(c), resp: AxiRespOkay, fired: 0,
                            cycles: int'(b), release_at: 0});
      end
      "bhold_cpl": begin
        void'($sscanf(line, "%s %h %h %h %h", cmd, a, b, c, d));
        injects.push_back('{kind: InjBHoldCpl, addr: addr_t'(a), addr_high: '0, word: int'(b),
                            bitpos: int'(c), count: 1, resp: AxiRespOkay, fired: 0,
                            cycles: int'(d), release_at: 0});
      end
      // a response held at the gate of the burst at an address
      "gate_wait": begin
        void'($sscanf(line, "%s %h", cmd, a));
        while (!gate_waiting(addr_t'(a))) @(cb);
        $display("[%0d] response of the burst at %h held at its gate on port %0d", cycle, a,
                 gate_port[addr_t'(a)]);
      end
      // every outstanding read held at a gate
      "gate_quiet": begin
        while (reads_outstanding() != gated_reads()) @(cb);
        $display("[%0d] every outstanding read held at a gate", cycle);
      end
      // gaps of a sweep point in cycles, as signed 64-bit values
      "sweep_point": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        sweep_points.push_back('{first: longint'(a), second: longint'(b)});
      end
      // bursts of the reference gate and of the point's two gates
      "sweep_open": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        sweep_open(addr_t'(a), addr_t'(b), addr_t'(c));
      end
      "sweep_check": sweep_check();
      "sweep_done": begin
        if (sweep_points.size() != 0) begin
          fail($sformatf("%0d sweep points never placed, the first at %0d and %0d cycles",
                         sweep_points.size(), sweep_points[0].first, sweep_points[0].second));
        end else begin
          $display("[%0d] SWEEP %0d points placed, %0d trials spared", cycle, sweep_placed,
                   sweep_spared);
        end
      end
      "wait_held": begin
        void'($sscanf(line, "%s %h", cmd, a));
        while (!held_b.exists(addr_t'(a)) || held_b[addr_t'(a)] == 0) @(cb);
        $display("[%0d] B of the burst at %h is held", cycle, a);
      end
      "bheld": begin
        void'($sscanf(line, "%s %h", cmd, a));
        if (!held_b.exists(addr_t'(a)) || held_b[addr_t'(a)] == 0) begin
          fail($sformatf("no held B of the burst at %h is pending", a));
        end
      end
      "rerr", "berr": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        injects.push_back('{kind: word == "rerr" ? InjReadErr : InjWriteErr, addr: addr_t'(a),
                            addr_high: '0, word: 0, bitpos: 0, count: int'(c), resp: b[1:0], fired: 0, cycles: 0,
                            release_at: 0});
      end
      "wr": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        reg_write(a[15:0], b[31:0]);
      end
      "wre": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        apb_checked(1'b1, a[15:0], b[31:0], data, 1'b1);
      end
      // one write with the given PSTRB, and for wres PSLVERR expected
      "wrs", "wres": begin
        logic [3:0] kept_strb = write_strb;
        bit         kept_random = strb_random;
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        write_strb  = c[3:0];
        strb_random = 1'b0;
        apb_checked(1'b1, a[15:0], b[31:0], data, word == "wres");
        write_strb  = kept_strb;
        strb_random = kept_random;
      end
      // PSTRB of writes and PPROT: a value, or 10 and 8 for a draw per access
      "apb_mode": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        strb_random = a >= 64'h10;
        write_strb  = a[3:0];
        prot_random = b >= 64'h8;
        access_prot = b[2:0];
      end
      "rd": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        reg_read(a[15:0], data);
        if ((data & c[31:0]) != b[31:0]) begin
          fail($sformatf("register %h reads %h, expected %h under mask %h", a[15:0], data,
                         b[31:0], c[31:0]));
        end
      end
      "rde": begin
        void'($sscanf(line, "%s %h", cmd, a));
        apb_checked(1'b0, a[15:0], '0, data, 1'b1);
        if (data != '0) fail($sformatf("unmapped read of %h returned %h", a[15:0], data));
      end
      "poll": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        polls = 0;
        forever begin
          reg_read(a[15:0], data);
          if ((data & c[31:0]) == b[31:0]) break;
          polls++;
          repeat (PollGap) @(cb);
        end
        $display("[%0d] register %h reached %h", cycle, a[15:0], data);
      end
      "pollge": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        forever begin
          reg_read(a[15:0], data);
          if ((data & c[31:0]) >= b[31:0]) break;
          repeat (PollGap) @(cb);
        end
        $display("[%0d] register %h reached %h", cycle, a[15:0], data);
      end
      // software writes one beat of card memory, such as a descriptor
      "memwr": begin
        void'($sscanf(line, "%s %h %h", cmd, a, beat_data));
        mem_write(addr_t'(a), beat_data, '1);
      end
      "pollt": begin
        void'($sscanf(line, "%s %h %h %h %h", cmd, a, b, c, d));
        polls = 0;
        forever begin
          reg_read(a[15:0], data);
          if ((data & c[31:0]) == b[31:0]) break;
          polls += PollGap + 3;
          if (polls > int'(d)) begin
            fail($sformatf("register %h reads %h, expected %h under mask %h within %0d cycles",
                           a[15:0], data, b[31:0], c[31:0], d));
            break;
          end
          repeat (PollGap) @(cb);
        end
      end
      "idle": begin
        void'($sscanf(line, "%s %h", cmd, a));
        repeat (int'(a)) @(cb);
      end
      "mark": begin
        void'($sscanf(line, "%s %h", cmd, a));
        marks[int'(a)] = cycle;
      end
      "doorbell": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        reg_write(QueueBase + QueueStride * a[15:0] + 16'h010, b[31:0]);
        marks[int'(c)] = cycle;
        $display("[%0d] doorbell of queue %0d at tail %0d", cycle, a, b);
      end
      "span": begin
        void'($sscanf(line, "%s %h %h %h %h", cmd, a, b, c, d));
        wait_cpl_written(int'(b), int'(c));
        spans[int'(a)] = cpl_written[(int'(b) << 16) | int'(c)] - marks[int'(a)];
        $display("[%0d] queue %0d ring index %0d: %0d cycles from doorbell to completion record",
                 cycle, b, c, spans[int'(a)]);
        if (ar_taken.exists(addr_t'(d)) && ar_taken[addr_t'(d)] >= marks[int'(a)]) begin
          $display("[%0d]   descriptor read taken %0d cycles after the doorbell", cycle,
                   ar_taken[addr_t'(d)] - marks[int'(a)]);
        end
      end
      "span_max": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        if (!spans.exists(int'(a))) begin
          fail($sformatf("span %0d was never measured", a));
        end else if (spans[int'(a)] > b) begin
          fail($sformatf("span %0d took %0d cycles, bound %0d", a, spans[int'(a)], b));
        end else begin
          $display("[%0d] span %0d: %0d cycles within the bound of %0d", cycle, a, spans[int'(a)], b);
        end
      end
      "cpl_first": begin
        int unsigned first;
        int unsigned second;
        void'($sscanf(line, "%s %h %h %h %h", cmd, a, b, c, d));
        first  = (int'(a) << 16) | int'(b);
        second = (int'(c) << 16) | int'(d);
        while (!cpl_written.exists(first) && !cpl_written.exists(second)) @(cb);
        if (!cpl_written.exists(first)) begin
          fail($sformatf("queue %0d ring index %0d completed before queue %0d ring index %0d", c, d,
                         a, b));
        end else if (cpl_written.exists(second) && cpl_written[second] <= cpl_written[first]) begin
          fail($sformatf("queue %0d ring index %0d completed no later than queue %0d ring index %0d",
                         c, d, a, b));
        end else begin
          $display("[%0d] queue %0d ring index %0d completed ahead of queue %0d ring index %0d", cycle,
                   a, b, c, d);
        end
      end
      "aw_absent": begin
        void'($sscanf(line, "%s %h", cmd, a));
        if (aw_seen.exists(addr_t'(a))) begin
          fail($sformatf("AW at %h already presented in cycle %0d", a, aw_seen[addr_t'(a)]));
        end else begin
          $display("[%0d] no AW at %h presented yet", cycle, a);
        end
      end
      "aw_times": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        if (!aw_count.exists(addr_t'(a)) || aw_count[addr_t'(a)] != int'(b)) begin
          fail($sformatf("burst at %h written %0d times, expected %0d", a,
                         aw_count.exists(addr_t'(a)) ? aw_count[addr_t'(a)] : 0, b));
        end else begin
          $display("[%0d] burst at %h written %0d times", cycle, a, b);
        end
      end
      "r_held": begin
        void'($sscanf(line, "%s %h", cmd, a));
        if (!ar_taken.exists(addr_t'(a))) begin
          fail($sformatf("no AR at %h taken, so its data was never held", a));
        end else if (r_seen.exists(addr_t'(a))) begin
          fail($sformatf("R data at %h already taken in cycle %0d", a, r_seen[addr_t'(a)]));
        end else begin
          $display("[%0d] R data at %h still held", cycle, a);
        end
      end
      "rate": begin
        void'($sscanf(line, "%s %h %h %h %h", cmd, a, b, c, d));
        check_rate(int'(a), int'(b), int'(c), d);
      end
      "wait_aw": begin
        void'($sscanf(line, "%s %h", cmd, a));
        while (!aw_seen.exists(addr_t'(a))) @(cb);
        $display("[%0d] AW at %h presented in cycle %0d", cycle, a, aw_seen[addr_t'(a)]);
      end
      "wait_r": begin
        void'($sscanf(line, "%s %h", cmd, a));
        while (!r_seen.exists(addr_t'(a))) @(cb);
        $display("[%0d] R beat at %h taken in cycle %0d", cycle, a, r_seen[addr_t'(a)]);
      end
      "wait_bdone": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        while (!b_done.exists(addr_t'(a)) || b_done[addr_t'(a)] < int'(b)) @(cb);
        $display("[%0d] %0d B responses of the burst at %h taken", cycle, b, a);
      end
      "wait_cpl": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        while (!cpl_acked.exists((int'(a) << 16) | int'(b))) @(cb);
        $display("[%0d] queue %0d ring index %0d: completion record acknowledged", cycle, a, b);
      end
      "wait_err": begin
        void'($sscanf(line, "%s %h", cmd, a));
        while (!watches[int'(a)].err_seen) @(cb);
      end
      "wait_bfly": begin
        longint unsigned start = bfly_changes;
        while (bfly_changes == start) @(cb);
        $display("[%0d] butterfly %0d output moves", cycle, ForcedBfly);
      end
      "force_bfly": begin
        longint unsigned start = bfly_injected;
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        if (b < 64'(NumWatches)) watch_error(int'(b), "butterfly output forced");
        bfly_force_cycles = int'(a);
        while (bfly_force_cycles != 0) @(cb);
        $display("[%0d] butterfly %0d output forced for %0d cycles, %0d results changed", cycle,
                 ForcedBfly, a, bfly_injected - start);
        if (bfly_injected == start) fail("the butterfly force changed no result that was taken");
      end
      "spad_rows": begin
        void'($sscanf(line, "%s %h", cmd, a));
        if (int'(a) != int'(TbCfg.SpadRows)) begin
          fail($sformatf("case needs %0d scratchpad rows, this build has %0d", a, TbCfg.SpadRows));
        end
      end
      "unit_wait": begin
        longint unsigned start;
        void'($sscanf(line, "%s %h", cmd, a));
        if (a >= 64'(NumProbes) || !ProbesPresent[int'(a)]) begin
          fail($sformatf("probe %0d is not in this testbench build", a));
        end else begin
          start = probes[int'(a)].rd_count;
          while (probes[int'(a)].rd_count == start) @(cb);
          $display("[%0d] probe %0d reads the scratchpad", cycle, a);
        end
      end
      "unit_force": begin
        longint unsigned start;
        // the site is optional and only the conversion probe has a second one
        d = 64'(SiteFirst);
        void'($sscanf(line, "%s %h %h %h %h", cmd, a, b, c, d));
        if (a >= 64'(NumProbes) || !ProbesPresent[int'(a)]) begin
          fail($sformatf("probe %0d is not in this testbench build", a));
        end else if (d >= 64'(NumSites) || (d != 64'(SiteFirst) && a != 64'(ProbeBcu))) begin
          fail($sformatf("probe %0d has no force site %0d", a, d));
        end else begin
          if (c < 64'(NumWatches)) watch_error(int'(c), $sformatf("probe %0d forced", a));
          probes_armed = 1'b1;
          start = unit_injected[int'(a)];
          unit_force_site[int'(a)] = int'(d);
          unit_force_cycles[int'(a)] = int'(b);
          while (unit_force_cycles[int'(a)] != 0) @(cb);
          $display("[%0d] probe %0d datapath forced at site %0d for %0d cycles, %0d words changed",
                   cycle, a, d, b, unit_injected[int'(a)] - start);
          if (unit_injected[int'(a)] == start) begin
            fail($sformatf("the force of probe %0d site %0d changed no word that was taken", a, d));
          end
        end
      end
      "unit_active": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        if (a >= 64'(NumProbes) || !ProbesPresent[int'(a)]) begin
          fail($sformatf("probe %0d is not in this testbench build", a));
        end else if (probes[int'(a)].rd_count == 0 || cycle - probes[int'(a)].last_rd > b) begin
          fail($sformatf("probe %0d last read the scratchpad %0d cycles ago, expected within %0d", a,
                         cycle - probes[int'(a)].last_rd, b));
        end else begin
          $display("[%0d] probe %0d read the scratchpad %0d cycles ago", cycle, a,
                   cycle - probes[int'(a)].last_rd);
        end
      end
      "unit_abort_check": begin
        b = 64'(NumProbes);
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        check_unit_abort(int'(a), int'(b));
      end
      "const_both": begin
        if (const_both_cycles == 0) begin
          fail("the vector and conversion units never presented a constant request in one cycle");
        end else begin
          $display("[%0d] both constant consumers presented a request in %0d cycles", cycle,
                   const_both_cycles);
        end
      end
      "const_done_wait": begin
        longint unsigned start = const_done_count;
        if (!ProbesPresent[ProbeBcu]) begin
          fail("the basis conversion probe is not in this testbench build");
        end else begin
          while (const_done_count == start) @(cb);
          $display("[%0d] constant block landed", cycle);
        end
      end
      "const_flip": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        if (!ProbesPresent[ProbeBcu]) begin
          fail("the basis conversion probe is not in this testbench build");
        end else begin
          const_poke = '{valid: 1'b1, bank: 0, row: int'(a), mask: b[CodeW-1:0]};
          while (const_poke.valid) @(cb);
          $display("[%0d] constant word %0d flipped by %h", cycle, a, b[CodeW-1:0]);
        end
      end
      "wait_lanes": begin
        longint unsigned start = lane_rows;
        while (lane_rows == start) @(cb);
        $display("[%0d] rows reach the vector lanes", cycle);
      end
      "force_lane": begin
        longint unsigned start = lane_injected;
        void'($sscanf(line, "%s %h", cmd, a));
        lane_force_cycles = int'(a);
        while (lane_force_cycles != 0) @(cb);
        $display("[%0d] vector lane %0d register forced for %0d cycles, %0d words changed", cycle,
                 ForcedLane, a, lane_injected - start);
        if (lane_injected == start) fail("the vector lane force changed no word that was taken");
      end
      "mod_flip": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        mod_poke = '{valid: 1'b1, bank: 0, row: int'(a), mask: b[CodeW-1:0]};
        while (mod_poke.valid) @(cb);
        $display("[%0d] q word of modulus %0d flipped by %h", cycle, a, b[CodeW-1:0]);
      end
      "sum_force": begin
        longint unsigned start = sum_rows;
        longint unsigned injected = sum_injected;
        void'($sscanf(line, "%s %h", cmd, a));
        while (sum_rows == start) @(cb);
        sum_force_cycles = int'(a);
        while (sum_force_cycles != 0) @(cb);
        $display("[%0d] transform result sum held at zero for %0d cycles, %0d sums changed", cycle,
                 a, sum_injected - injected);
        if (sum_injected == injected) fail("the sum force changed no partial sum that was taken");
      end
      "aut_drop": begin
        void'($sscanf(line, "%s %h", cmd, a));
        aut_drop_rows = int'(a);
        while (aut_drop_rows != 0) @(cb);
        $display("[%0d] %0d automorphism result rows dropped", cycle, a);
      end
      "spad_flip": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        poke_spad(int'(a), b[RelAddrW-1:0], c[CodeW-1:0]);
      end
      "seed_flip": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        seed_poke = '{valid: 1'b1, bank: 0, row: int'(a), mask: b[CodeW-1:0]};
        while (seed_poke.valid) @(cb);
        $display("[%0d] seed table word %0d flipped by %h", cycle, a, b[CodeW-1:0]);
      end
      "watch": begin
        void'($sscanf(line, "%s %h %h %h %h %h", cmd, a, b, c, d, e));
        watches[int'(a)] = '{used: 1'b1, rd_low: addr_t'(b), rd_high: addr_t'(c),
                             wr_low: addr_t'(d), wr_high: addr_t'(e), default: '0};
      end
      "abort_check": begin
        void'($sscanf(line, "%s %h", cmd, a));
        check_abort(int'(a));
      end
      "watch_snap": begin
        void'($sscanf(line, "%s %h", cmd, a));
        watches[int'(a)].snap_rd    = watches[int'(a)].rd_beats;
        watches[int'(a)].snap_wr    = watches[int'(a)].wr_beats;
        watches[int'(a)].snap_cycle = cycle;
      end
      "watch_show": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        show_traffic(int'(a), b != 0);
      end
      "write_once": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        check_write_once(addr_t'(a), addr_t'(b), int'(c));
      end
      "expect_bursts": begin
        void'($sscanf(line, "%s %h", cmd, a));
        if (bursts_checked < a) begin
          fail($sformatf("only %0d bursts checked against the 4 KiB rule, expected at least %0d",
                         bursts_checked, a));
        end else begin
          $display("[%0d] %0d bursts checked against the 4 KiB rule (at least %0d expected)", cycle,
                   bursts_checked, a);
        end
      end
      "rdge": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        reg_read(a[15:0], data);
        if ((data & c[31:0]) < b[31:0]) begin
          fail($sformatf("register %h reads %h, expected at least %h under mask %h", a[15:0],
                         data, b[31:0], c[31:0]));
        end else begin
          $display("[%0d] register %h reads %h", cycle, a[15:0], data);
        end
      end
      "busy_range": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        busy_low  = addr_t'(a);
        busy_high = addr_t'(b);
      end
      "busy_show": begin
        void'($sscanf(line, "%s %h", cmd, a));
        show_busy(int'(a));
      end
      "lat_show": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        show_latency(addr_t'(a), int'(b), int'(c));
      end
      "key_full_check": begin
        $display("[%0d] KEY aborts %0d, with every port at its window %0d", cycle, key_aborts,
                 key_full_aborts);
        if (key_full_aborts == 0) fail("no key stream was aborted with its window full");
      end
      "const_full_check": begin
        $display("[%0d] CONST cycles with constant bursts out while port 3 had only reserved trackers: %0d",
                 cycle, const_beside_full);
        if (const_beside_full == 0) fail("no constant burst was out while port 3 was full");
      end
      // BREADY and RREADY in the first cycle after each internal reset
      "ready_exit_check": begin
        void'($sscanf(line, "%s %h", cmd, a));
        check_ready_exits(int'(a));
      end
      // the port checkers saw enough traffic for their rules to have run
      "axi_seen": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        check_axi_seen(int'(a), int'(b), c);
      end
      // bursts of a port with AW taken and the last W beat not yet taken
      "aw_queue_check": begin
        void'($sscanf(line, "%s %h", cmd, a));
        for (int p = 0; p < AxiPorts; p++) begin
          $display("[%0d] AWQ port %0d: up to %0d bursts between AW and the last W beat (limit %0d)",
                   cycle, p, axi_aw_ahead_peak[p], a);
          if (axi_aw_ahead_peak[p] > int'(a)) begin
            fail($sformatf("port %0d held %0d bursts between AW and the last W beat, limit %0d",
                           p, axi_aw_ahead_peak[p], a));
          end
        end
      end
      // queue, ring index, register, data, whether the records are taken first,
      // and cycles from the B handshake to the write (zero if left out)
      "cpl_meet": begin
        if ($sscanf(line, "%s %h %h %h %h %h %h", cmd, a, b, c, d, e, data) < 7) data = '0;
        cpl_meet(int'(a), int'(b), c[15:0], d[31:0], e[0], 1'b1, '0, int'(data));
      end
      // queue, ring index, register, value, mask, and cycles from the B handshake to the read
      "cpl_meet_rd": begin
        void'($sscanf(line, "%s %h %h %h %h %h %h", cmd, a, b, c, d, e, data));
        cpl_meet(int'(a), int'(b), c[15:0], d[31:0], 1'b0, 1'b0, e[31:0], int'(data));
      end
      "seed_meet": begin
        void'($sscanf(line, "%s %h %h %h %h", cmd, a, b, c, d));
        seed_meet(int'(a), b[15:0], int'(c), d[31:0]);
      end
      // write address and data, register, value before and after the
      // interrupt cause, idle cycles before the first read, cycle limit
      "irq_edge_rd": begin
        logic [63:0] f;
        logic [63:0] g;
        void'($sscanf(line, "%s %h %h %h %h %h %h %h", cmd, a, b, c, d, e, f, g));
        irq_edge_rd(a[15:0], b[31:0], c[15:0], d[31:0], e[31:0], int'(f), g);
      end
      // doorbell address and data, and its delay in cycles after the first
      "meet_bell": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        meet_bells.push_back('{addr: a[15:0], data: b[31:0], delay: longint'(c)});
      end
      "meet_rd": begin
        void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
        meet_reads.push_back('{addr: a[15:0], value: b[31:0], mask: c[31:0]});
      end
      // slot of the leads aimed with, whether the most common lead is taken,
      // slot to keep the new lead, offset of the first access from the push,
      // whether a write comes first, its address and data, whether irq_o must
      // rise once, trial kind, cycle limit
      "fault_meet": begin
        logic [63:0] f;
        logic [63:0] g;
        logic [63:0] h;
        logic [63:0] k;
        logic [63:0] m;
        void'($sscanf(line, "%s %h %h %h %h %h %h %h %h %h %h", cmd, a, b, c, d, e, f, g, h, k, m));
        fault_meet(int'(a), b[0], int'(c), longint'(d), e[0], f[15:0], g[31:0], h[0], int'(k), m);
      end
      "meet_need": begin
        void'($sscanf(line, "%s %h", cmd, a));
        if (!meet_met.exists(int'(a))) fail($sformatf("no timed trial of kind %0d met its push", a));
        else $display("[%0d] MEET %0d trials of kind %0d met their push", cycle, meet_met[int'(a)], a);
      end
      "chain": begin
        void'($sscanf(line, "%s %h", cmd, a));
        if (a != 0) chain_start();
        else chain_end();
      end
      "seed_met": begin
        if (seed_met == 0) fail("no MOD_CFG write met a seed-table error in its cycle");
        else $display("[%0d] MEET %0d MOD_CFG writes met a seed-table error", cycle, seed_met);
      end
      "irq_high": begin
        repeat (3) @(cb);
        if (!cb.irq_i) fail("irq_o low with an enabled cause set");
      end
      "cpl": run_completions();
      "faults": pop_faults();
      "faults_done": faults_done();
      "irq_low": begin
        repeat (3) @(cb);
        if (cb.irq_i) fail("irq_o still high after every enabled cause was cleared");
      end
      "reset_reads": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        while (reads_outstanding() < int'(a)) @(cb);
        $display("[%0d] reset with %0d reads outstanding", cycle, reads_outstanding());
        reset_pulse(int'(b));
      end
      "reset": begin
        void'($sscanf(line, "%s %h", cmd, a));
        reset_pulse(int'(a));
      end
      "wr_first": begin
        void'($sscanf(line, "%s %h %h", cmd, a, b));
        if (!cb.in_reset_i) fail("wr_first issued outside reset");
        reg_write(a[15:0], b[31:0]);
      end
      "rd_in_reset": begin
        void'($sscanf(line, "%s %h %h %h %h", cmd, a, b, c, d));
        read_in_reset(int'(a), b[15:0], c[31:0], d[31:0]);
      end
      default: fail($sformatf("unknown script command: %s", line));
    endcase
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string dir;

    // The design runs a few cycles from its random state unobserved before the
    // reset falls, so every asynchronously reset flop sees an edge.
    $assertoff(0, tb_vz_top.dut);
    rst_no    = 1'b1;
    apb_req_o = '0;
    clear_software_state();
    if ($value$plusargs("read_latency=%d", rlat_fixed) && rlat_fixed != 0) begin
      rlat_min = rlat_fixed;
      rlat_max = rlat_fixed;
      $display("read latency fixed at %0d cycles", rlat_fixed);
    end
    if (!$value$plusargs("case=%s", dir)) begin
      fail("no +case=<folder> given");
      test_done = 1'b1;
    end else begin
      $readmemh({dir, "/mem_init.hex"}, mem);
      $readmemh({dir, "/mem_expect.hex"}, exp_mem);
      $readmemh({dir, "/mem_mask.hex"}, exp_mask);
      if (mem.size() == 0) fail("empty memory image");
      repeat (3) @(negedge clk_i);
      rst_no  = 1'b0;
      powered = 1'b1;
      $asserton(0, tb_vz_top.dut);
      repeat (4) @(negedge clk_i);
      rst_no = 1'b1;
      @(cb);
      run_script({dir, "/script.txt"});
      check_injections();
      compare_memory();
      test_done = 1'b1;
    end
  end

endmodule
