// =============================================================================
// tb_vz_cmd.sv : command processor unit testbench
// =============================================================================

module tb_vz_cmd;

  import vz_pkg::*;

  // verilog_format: off
  localparam vz_cfg_t            Cfg         = VzSimCfg;
  localparam logic [NumExec-1:0] UnitPresent = NumExec'((1 << ExecLoad) | (1 << ExecStore) |
  // verilog_format: on
  (1 << ExecNtt));
  // verilog_format: off
  localparam int NumPages   = Cfg.SpadRows / PageRows;
  localparam int Watchdog   = 200_000;
  localparam int NumModels  = 3;
  localparam int UnitDepth  = 3;
  // verilog_format: on

  // register offsets
  // verilog_format: off
  localparam logic [15:0] RegId         = 16'h000;
  localparam logic [15:0] RegCtrl       = 16'h004;
  localparam logic [15:0] RegStatus     = 16'h008;
  localparam logic [15:0] RegRetryLimit = 16'h00C;
  localparam logic [15:0] RegWdog       = 16'h010;
  localparam logic [15:0] RegDrain      = 16'h014;
  localparam logic [15:0] RegStarve     = 16'h018;
  localparam logic [15:0] RegScrubInt   = 16'h01C;
  localparam logic [15:0] RegIrqStatus  = 16'h020;
  localparam logic [15:0] RegIrqEnable  = 16'h024;
  localparam logic [15:0] RegQueueFail  = 16'h028;
  localparam logic [15:0] RegEccCorr    = 16'h030;
  localparam logic [15:0] RegEccUncorr  = 16'h034;
  localparam logic [15:0] RegJobErr     = 16'h038;
  localparam logic [15:0] RegRetries    = 16'h03C;
  localparam logic [15:0] RegFaultCount = 16'h040;
  localparam logic [15:0] RegFaultPop   = 16'h044;
  localparam logic [15:0] RegFaultRec0  = 16'h048;
  localparam logic [15:0] RegSeedAddr   = 16'h060;
  localparam logic [15:0] RegSeedData   = 16'h064;
  localparam logic [15:0] RegModBase    = 16'h1000;

  localparam logic [7:0] QDrBaseLo = 8'h00;
  localparam logic [7:0] QDrBaseHi = 8'h04;
  localparam logic [7:0] QDrSize   = 8'h08;
  localparam logic [7:0] QDrHead   = 8'h0C;
  localparam logic [7:0] QDrTail   = 8'h10;
  localparam logic [7:0] QCrBaseLo = 8'h14;
  localparam logic [7:0] QCrBaseHi = 8'h18;
  localparam logic [7:0] QCrSize   = 8'h1C;
  localparam logic [7:0] QCrHead   = 8'h20;
  localparam logic [7:0] QCrTail   = 8'h24;
  localparam logic [7:0] QCtrl     = 8'h28;
  localparam logic [7:0] QStatus   = 8'h2C;
  // verilog_format: on

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  apb_req_t                          apb_req;
  apb_rsp_t                          apb_rsp;
  logic                              irq;
  vz_regs_t                          regs;
  ctr_clear_t                        ctr_clear;
  logic                              fault_pop;
  integ_status_t                     integ_status;
  desc_req_t                         desc_req;
  logic                              desc_req_ready;
  desc_beat_t                        desc_beat;
  cpl_req_t                          cpl_req;
  logic                              cpl_req_ready;
  cpl_rsp_t                          cpl_rsp;
  step_cmd_t                         step_cmd;
  logic        [NumExec-1:0]         step_valid;
  logic        [NumExec-1:0]         step_ready;
  unit_prog_t  [NumExec-1:0]         unit_prog;
  prog_query_t [NumExec-1:0]         prog_query;
  logic        [NumExec-1:0][LimbW-1:0] prog_count;
  mod_rd_req_t [NumExec-1:0]         mod_rd_req;
  mod_rd_rsp_t [NumExec-1:0]         mod_rd_rsp;
  seed_wr_t                          seed_wr;
  seed_ded_t                         seed_ded;
  logic                              spad_clear_done;
  logic        [NumExec-1:0][NumJobs-1:0] unit_busy;
  logic        [NumJobs-1:0]         abort_mask;
  job_start_t                        job_start;
  close_req_t                        close_req;
  close_rsp_t                        close_rsp;
  retry_t                            job_retry;
  job_fault_t                        job_fault;
  logic        [NumJobs-1:0]         job_active;
  logic        [NumJobs-1:0]         job_progress;
  err_event_t                        desc_err;
  err_event_t                        cpl_err;
  logic        [7:0]                 ecc_corr;

  vz_cmd #(
    .Cfg         (Cfg),
    .UnitPresent (UnitPresent)
  ) dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .apb_req_i         (apb_req),
    .apb_rsp_o         (apb_rsp),
    .irq_o             (irq),
    .regs_o            (regs),
    .ctr_clear_o       (ctr_clear),
    .fault_pop_o       (fault_pop),
    .integ_status_i    (integ_status),
    .desc_req_o        (desc_req),
    .desc_req_ready_i  (desc_req_ready),
    .desc_beat_i       (desc_beat),
    .cpl_req_o         (cpl_req),
    .cpl_req_ready_i   (cpl_req_ready),
    .cpl_rsp_i         (cpl_rsp),
    .step_cmd_o        (step_cmd),
    .step_valid_o      (step_valid),
    .step_ready_i      (step_ready),
    .store_room_i      ('1),
    .unit_prog_i       (unit_prog),
    .prog_query_i      (prog_query),
    .prog_count_o      (prog_count),
    .mod_rd_req_i      (mod_rd_req),
    .mod_rd_rsp_o      (mod_rd_rsp),
    .seed_wr_o         (seed_wr),
    .seed_ded_i        (seed_ded),
    .spad_clear_done_i (spad_clear_done),
    .unit_busy_i       (unit_busy),
    .abort_mask_i      (abort_mask),
    .job_start_o       (job_start),
    .close_req_o       (close_req),
    .close_rsp_i       (close_rsp),
    .job_retry_i       (job_retry),
    .job_fault_i       (job_fault),
    .job_active_o      (job_active),
    .job_progress_o    (job_progress),
    .desc_err_o        (desc_err),
    .cpl_err_o         (cpl_err),
    .ecc_corr_o        (ecc_corr)
  );

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  int n_pass;
  int n_fail;

  `define VZ_SELECT_FAILED n_fail
  `include "vz_unit_select.svh"

  function automatic void check(input bit cond, input string msg);
    if (cond) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("[%0d] FAIL: %s", cycle, msg);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      close_test(1);
      $display("watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", n_pass, n_fail + 1);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Descriptor model, written from the specification
  // ===========================================================================

  typedef logic [31:0] dwords_t[256];
  typedef logic [15:0][31:0] rec_t;

  function automatic logic [31:0] rotl(input logic [31:0] w, input int r);
    int k;
    k = r % 32;
    return (k == 0) ? w : ((w << k) | (w >> (32 - k)));
  endfunction

  function automatic logic [31:0] desc_sum(input dwords_t w);
    logic [31:0] s;
    s = '0;
    for (int i = 0; i < 256; i++) begin
      if (i != 15) s += rotl(w[i], i);
    end
    return s;
  endfunction

  function automatic void desc_clear(ref dwords_t w);
    for (int i = 0; i < 256; i++) w[i] = '0;
  endfunction

  function automatic void desc_hdr(ref dwords_t w, input logic [31:0] tag, input int log_n,
                                   input int steps, input bit wait_prev, input int slots,
                                   input logic [47:0] wbase, input logic [31:0] wlen_kib);
    w[0] = tag;
    w[1] = 32'(log_n) | (32'(steps) << 8) | (32'(wait_prev) << 16);
    w[2] = 32'(slots);
    w[3] = '0;
    w[4] = wbase[31:0];
    w[5] = 32'(wbase[47:32]);
    w[6] = wlen_kib;
  endfunction

  function automatic logic [31:0] step_w0(input int op, input int prod, input bit has_prod,
                                          input bit sync_whole, input bit barrier);
    return 32'(op) | (32'(prod) << 8) | (32'(has_prod) << 12) | (32'(sync_whole) << 13) |
           (32'(barrier) << 14);
  endfunction

  function automatic void put_rec(ref dwords_t w, input int s, input rec_t r);
    for (int i = 0; i < 16; i++) w[16*(s+1)+i] = r[i];
  endfunction

  function automatic rec_t ntt_rec(input int op, input int limbs, input int first_mod,
                                   input int sin, input int sout, input int stmp, input int stmp2,
                                   input int prod, input bit has_prod, input bit sync_whole,
                                   input bit barrier);
    rec_t r;
    r    = '0;
    r[0] = step_w0(op, prod, has_prod, sync_whole, barrier);
    r[1] = 32'(limbs) | (32'(first_mod) << 8);
    r[2] = 32'(sin) | (32'(sout) << 8) | (32'(stmp) << 16) | (32'(stmp2) << 24);
    return r;
  endfunction

  function automatic rec_t xfer_rec(input int op, input int limbs, input int first_mod,
                                    input logic [47:0] mem_base, input logic [47:0] ext_base,
                                    input logic [31:0] ext_kib, input int prod, input bit has_prod,
                                    input bit sync_whole);
    rec_t r;
    r     = '0;
    r[0]  = step_w0(op, prod, has_prod, sync_whole, 1'b0);
    r[1]  = 32'(limbs) | (32'(first_mod) << 8);
    r[2]  = 32'h0000_0000;
    r[3]  = mem_base[31:0];
    r[4]  = 32'(mem_base[47:32]);
    r[5]  = 32'd0;
    r[6]  = 32'd5;
    r[7]  = 32'd0;
    r[8]  = 32'd0;
    r[9]  = 32'd0;
    r[10] = 32'd16;
    r[11] = 32'd0;
    if (op == 1) begin
      r[12] = ext_base[31:0];
      r[13] = 32'(ext_base[47:32]);
      r[14] = ext_kib;
    end
    return r;
  endfunction

  function automatic void desc_seal(ref dwords_t w);
    w[15] = desc_sum(w);
  endfunction

  // a LOAD, a forward NTT chained on it limb by limb, and a whole-step STORE
  function automatic void std_job(ref dwords_t w, input logic [31:0] tag, input int log_n,
                                  input int limbs, input int slots, input bit wait_prev);
    desc_clear(w);
    desc_hdr(w, tag, log_n, 3, wait_prev, slots, 48'h0000_4000_0000, 32'd1024);
    put_rec(w, 0, xfer_rec(
            1, limbs, 0, 48'h0000_1000_0000, 48'h0000_1000_0000, 32'd4096, 0, 1'b0, 1'b0));
    put_rec(w, 1, ntt_rec(8'h10, limbs, 0, 0, limbs, 2 * limbs, 0, 0, 1'b1, 1'b0, 1'b0));
    put_rec(w, 2, xfer_rec(2, limbs, 0, 48'h0000_4000_0000, 48'h0, 32'd0, 1, 1'b1, 1'b1));
    desc_seal(w);
  endfunction

  // ===========================================================================
  // Card memory: descriptor rings and completion rings
  // ===========================================================================

  logic [511:0] mem[logic [47:0]];

  function automatic logic [511:0] mem_rd(input logic [47:0] addr);
    if (mem.exists(addr >> 6)) return mem[addr>>6];
    return '0;
  endfunction

  logic [47:0] dr_base [NumQueues];
  int          dr_size [NumQueues];
  int          dr_tail [NumQueues];
  logic [47:0] cr_base [NumQueues];
  int          cr_size [NumQueues];
  int          cr_tail [NumQueues];
  int          cr_head [NumQueues];
  bit          auto_cr [NumQueues];
  dwords_t     desc_of [logic [31:0]];

  // expected completions per queue in ring order
  typedef struct {
    logic [31:0] tag;
    logic [15:0] ring;
    logic [3:0]  status;
    logic [3:0]  attempts;
    logic [7:0]  cause;
    logic [7:0]  rule;
    logic [3:0]  unit;
    logic [3:0]  step;
    logic [63:0] detail;
  } exp_t;

  exp_t exp_q[NumQueues][$];

  function automatic exp_t exp_ok(input logic [31:0] tag, input int ring);
    exp_t e;
    e          = '{default: '0};
    e.tag      = tag;
    e.ring     = 16'(ring);
    e.status   = StatusOk;
    e.attempts = 4'd1;
    return e;
  endfunction

  function automatic exp_t exp_status(input logic [31:0] tag, input int ring,
                                      input logic [3:0] status, input logic [7:0] rule);
    exp_t e;
    e        = '{default: '0};
    e.tag    = tag;
    e.ring   = 16'(ring);
    e.status = status;
    e.rule   = rule;
    return e;
  endfunction

  // ===========================================================================
  // Load engine stand-in: descriptor reads
  // ===========================================================================

  typedef struct {
    int          slot;
    logic [47:0] addr;
    int          beat;
    int          wait_cycles;
    bit          err;
    bit          corrupt;
  } fetch_t;

  fetch_t fetches [$];
  int     desc_err_left [logic [47:0]];
  int     desc_bad_left [logic [47:0]];
  int     desc_fetch_count [logic [47:0]];
  int     desc_ready_pct;
  int     fetch_slot_busy [NumFetchSlots];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_req_ready <= 1'b0;
      desc_beat      <= '0;
      fetches.delete();
      for (int s = 0; s < NumFetchSlots; s++) fetch_slot_busy[s] = 0;
    end else begin
      desc_beat.valid <= 1'b0;
      if (desc_req.valid && desc_req_ready) begin
        fetch_t f;
        f.slot        = int'(desc_req.slot);
        f.addr        = desc_req.addr;
        f.beat        = 0;
        f.wait_cycles = 2 + int'($urandom_range(0, 12));
        f.err         = 1'b0;
        f.corrupt     = 1'b0;
        check(desc_req.addr[9:0] == '0, "descriptor fetch 1 KiB aligned");
        check(fetch_slot_busy[f.slot] == 0, "descriptor fetch slot free");
        check(mem.exists(desc_req.addr >> 6), $sformatf(
              "fetch of a written descriptor %h", desc_req.addr));
        fetch_slot_busy[f.slot] = 1;
        if (desc_fetch_count.exists(f.addr)) desc_fetch_count[f.addr]++;
        else desc_fetch_count[f.addr] = 1;
        if (desc_err_left.exists(f.addr) && desc_err_left[f.addr] > 0) begin
          f.err = 1'b1;
          desc_err_left[f.addr]--;
        end
        if (desc_bad_left.exists(f.addr) && desc_bad_left[f.addr] > 0) begin
          f.corrupt = 1'b1;
          desc_bad_left[f.addr]--;
        end
        fetches.push_back(f);
      end
      desc_req_ready <= ($urandom_range(0, 99) < desc_ready_pct);

      // one beat per cycle from a random fetch whose latency has passed
      begin
        int cand[$];
        cand.delete();
        for (int i = 0; i < fetches.size(); i++) begin
          if (fetches[i].wait_cycles > 0) fetches[i].wait_cycles--;
          else cand.push_back(i);
        end
        if (cand.size() > 0) begin
          int           k;
          logic [511:0] d;
          k = cand[$urandom_range(0, cand.size() - 1)];
          d = mem_rd(fetches[k].addr + 48'(64 * fetches[k].beat));
          if (fetches[k].corrupt && fetches[k].beat == 7) d[100] = ~d[100];
          desc_beat.valid <= 1'b1;
          desc_beat.slot  <= FetchSlotW'(fetches[k].slot);
          desc_beat.beat  <= 4'(fetches[k].beat);
          desc_beat.err   <= fetches[k].err && (fetches[k].beat == 3);
          desc_beat.data  <= d;
          fetches[k].beat++;
          if (fetches[k].beat == 16) begin
            fetch_slot_busy[fetches[k].slot] = 0;
            fetches.delete(k);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Store engine stand-in: completion records
  // ===========================================================================

  typedef struct {
    int       queue;
    int       wait_cycles;
    bit       ok;
    cpl_req_t req;
  } cpl_pend_t;

  cpl_pend_t cpl_pend [$];
  int        cpl_fail_left [NumQueues];
  bit        cpl_out [NumQueues];
  int        cpl_ready_pct;
  int        cpl_writes;

  function automatic void check_record(input int q, input cpl_req_t r);
    cpl_rec_t rec;
    exp_t     e;
    rec = cpl_rec_t'(r.data);
    if (exp_q[q].size() == 0) begin
      check(1'b0, $sformatf("unexpected completion on queue %0d tag %h", q, rec.job_tag));
      return;
    end
    e = exp_q[q].pop_front();
    check(rec.job_tag == e.tag, $sformatf(
          "q%0d completion tag %h expected %h", q, rec.job_tag, e.tag));
    check(rec.ring_index == e.ring, $sformatf(
          "q%0d tag %h ring %0d expected %0d", q, e.tag, rec.ring_index, e.ring));
    check(rec.queue == QueueW'(q), "completion queue field");
    check(rec.status == e.status, $sformatf(
          "q%0d tag %h status %0d expected %0d", q, e.tag, rec.status, e.status));
    check(rec.attempts == e.attempts, $sformatf(
          "q%0d tag %h attempts %0d expected %0d", q, e.tag, rec.attempts, e.attempts));
    check(rec.rule == e.rule, $sformatf(
          "q%0d tag %h rule %0d expected %0d", q, e.tag, rec.rule, e.rule));
    check(rec.cause == e.cause, $sformatf(
          "q%0d tag %h cause %0d expected %0d", q, e.tag, rec.cause, e.cause));
    check(rec.unit == e.unit && rec.step == e.step && rec.detail == e.detail, $sformatf(
          "q%0d tag %h fault location", q, e.tag));
    check(rec.reserved == '0 && rec.reserved1 == '0 && rec.reserved2 == '0 && rec.reserved3 == '0,
          "completion reserved words zero");
    check(r.addr == cr_base[q] + 48'(64 * (cr_tail[q] % cr_size[q])), $sformatf(
          "q%0d completion address %h", q, r.addr));
    check((cr_tail[q] - cr_head[q]) < cr_size[q], $sformatf("q%0d completion ring not full", q));
  endfunction

  // holds every completion response back while set
  bit cpl_hold = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_req_ready <= 1'b0;
      cpl_rsp       <= '0;
      cpl_pend.delete();
      for (int q = 0; q < NumQueues; q++) cpl_out[q] = 1'b0;
    end else begin
      cpl_rsp.valid <= 1'b0;
      if (cpl_req.valid && cpl_req_ready) begin
        cpl_pend_t p;
        int        q;
        q = int'(cpl_req.queue);
        check(!cpl_out[q], $sformatf("one completion outstanding on queue %0d", q));
        cpl_out[q]    = 1'b1;
        p.queue       = q;
        p.wait_cycles = 1 + int'($urandom_range(0, 8));
        p.ok          = 1'b1;
        p.req         = cpl_req;
        if (cpl_fail_left[q] > 0) begin
          p.ok = 1'b0;
          cpl_fail_left[q]--;
        end
        cpl_pend.push_back(p);
      end
      cpl_ready_pct = (cpl_ready_pct == 0) ? 70 : cpl_ready_pct;
      cpl_req_ready <= ($urandom_range(0, 99) < cpl_ready_pct);

      for (int i = 0; i < cpl_pend.size(); i++) begin
        if (cpl_pend[i].wait_cycles > 0) cpl_pend[i].wait_cycles--;
      end
      if (!cpl_hold && cpl_pend.size() > 0 && cpl_pend[0].wait_cycles == 0) begin
        cpl_rsp.valid <= 1'b1;
        cpl_rsp.queue <= QueueW'(cpl_pend[0].queue);
        cpl_rsp.ok    <= cpl_pend[0].ok;
        cpl_out[cpl_pend[0].queue] = 1'b0;
        if (cpl_pend[0].ok) begin
          check_record(cpl_pend[0].queue, cpl_pend[0].req);
          mem[cpl_pend[0].req.addr>>6] = cpl_pend[0].req.data;
          cr_tail[cpl_pend[0].queue]++;
        end
        cpl_writes++;
        cpl_pend.delete(0);
      end
    end
  end

  // ===========================================================================
  // Integrity stand-in: attempts, close, abort, retry and fault
  // ===========================================================================

  typedef struct {
    bit          live;
    logic [31:0] tag;
    int          attempt;
    int          tries;
    bit          retry_pend;
    int          queue;
    int          ring;
    bit          aborted;
    int          abort_at;
    bit          close_fail;
    bit          closing;
    int          settle;
    int          region_base;
    int          region_pages;
    bit          region_held;
  } tjob_t;

  tjob_t tjob [NumJobs];
  int    abort_plan [logic [31:0]];
  int    abort_close [logic [31:0]];
  int    retry_limit_model;
  int    starts;
  int    retries_seen;
  int    faults_seen;
  int    wait_prev_starts;
  int    drain_plan [logic [31:0]];
  int    hold_busy [NumJobs];

  // fault records of the integrity unit
  fault_rec_t frec [$];
  int         frec_drop;

  typedef struct {
    int         queue;
    logic [7:0] cause;
    int         detail;
  } exp_err_t;

  exp_err_t exp_err[$];

  int frec_pushes;
  int frec_pushes_q;

  function automatic void push_frec(input fault_rec_t r);
    frec_pushes++;
    if (frec.size() < 32) frec.push_back(r);
    else frec_drop++;
  endfunction

  always @(posedge clk) frec_pushes_q <= frec_pushes;

  // a record push with no record, to place the cause in a chosen cycle
  logic fault_push_force = 1'b0;

  function automatic bit overlaps(input int a, input int an, input int b, input int bn);
    return (a < b + bn) && (b < a + an);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_rsp  <= '0;
      job_retry  <= '0;
      job_fault  <= '0;
      abort_mask <= '0;
      for (int j = 0; j < NumJobs; j++) tjob[j] = '{default: '0};
    end else begin
      close_rsp.valid <= 1'b0;
      job_retry.valid <= 1'b0;
      job_fault.valid <= 1'b0;

      if (job_start.valid) begin
        int j;
        j = int'(job_start.job);
        starts++;
        if (!tjob[j].retry_pend) begin
          bit busy_now;
          busy_now = 1'b0;
          for (int u = 0; u < NumExec; u++) busy_now |= unit_busy[u][j];
          check(!tjob[j].live, $sformatf("entry %0d reused while live", j));
          check(!busy_now, $sformatf("entry %0d reused while a unit holds it", j));
          if (desc_of.exists(job_start.job_tag) && desc_of[job_start.job_tag][1][16]) begin
            check(
              exp_q[job_start.queue].size() > 0 &&
                  exp_q[job_start.queue][0].tag == job_start.job_tag,
              $sformatf("WAIT_PREV job %h starts after its predecessors retired", job_start.job_tag
              ));
            wait_prev_starts++;
          end
          check(int'(job_start.attempt) == ((tjob[j].attempt + 1) % 16),
                $sformatf("entry %0d new owner continues the attempt tag", j));
          tjob[j]         = '{default: '0};
          tjob[j].live    = 1'b1;
          tjob[j].tag     = job_start.job_tag;
          tjob[j].queue   = int'(job_start.queue);
          tjob[j].ring    = int'(job_start.ring_index);
        end else begin
          check(
            tjob[j].live && tjob[j].tag == job_start.job_tag &&
                int'(job_start.attempt) == ((tjob[j].attempt + 1) % 16),
            $sformatf("retry start of entry %0d", j));
          tjob[j].tries++;
        end
        tjob[j].retry_pend = 1'b0;
        check(job_start.wdog_budget == regs.wdog_default, "watchdog budget defaulted");
        tjob[j].attempt    = int'(job_start.attempt);
        tjob[j].aborted    = 1'b0;
        tjob[j].closing    = 1'b0;
        tjob[j].close_fail = 1'b0;
        tjob[j].abort_at   = -1;
        if (abort_plan.exists(tjob[j].tag) && abort_plan[tjob[j].tag] > tjob[j].tries) begin
          tjob[j].abort_at = cycle + 2 + int'($urandom_range(0, 10));
        end
        if (abort_close.exists(tjob[j].tag) && abort_close[tjob[j].tag] > tjob[j].tries) begin
          tjob[j].close_fail = 1'b1;
        end
      end

      // close answered in the next cycle
      if (close_req.valid) begin
        int j;
        bit ok;
        j = int'(close_req.job);
        check(tjob[j].live && int'(close_req.attempt) == tjob[j].attempt, $sformatf(
              "close of entry %0d attempt %0d", j, close_req.attempt));
        check(unit_busy[ExecStore][j] == 1'b0, "close only with the store engine drained");
        ok = !tjob[j].aborted && !tjob[j].close_fail && (tjob[j].abort_at < 0);
        close_rsp.valid <= 1'b1;
        close_rsp.job   <= close_req.job;
        close_rsp.ok    <= ok;
        if (!ok) begin
          tjob[j].aborted = 1'b1;
          abort_mask[j] <= 1'b1;
          tjob[j].settle = 4;
        end else begin
          tjob[j].live        = 1'b0;
          tjob[j].region_held = 1'b0;
        end
      end

      for (int j = 0; j < NumJobs; j++) begin
        bit busy;
        bit drain;
        bit pending;
        busy = 1'b0;
        for (int u = 0; u < NumExec; u++) busy |= unit_busy[u][j];
        drain   = drain_plan.exists(tjob[j].tag);
        pending = tjob[j].live && tjob[j].aborted && !close_req.valid;
        if (tjob[j].live && !tjob[j].aborted && tjob[j].abort_at >= 0 &&
            cycle >= tjob[j].abort_at && !close_req.valid) begin
          tjob[j].aborted = 1'b1;
          tjob[j].settle  = 6;
          abort_mask[j] <= 1'b1;
        end
        if (pending && drain && tjob[j].settle == 0) begin
          fault_rec_t r;
          hold_busy[j] = 400;
          job_fault.valid      <= 1'b1;
          job_fault.job        <= JobW'(j);
          job_fault.quarantine <= 1'b1;
          job_fault.cause      <= CauseDrainTimeout;
          job_fault.unit       <= UnitStore;
          job_fault.step       <= 4'd2;
          job_fault.limb       <= '0;
          job_fault.detail     <= 64'(tjob[j].tag);
          abort_mask[j]        <= 1'b0;
          tjob[j].live         = 1'b0;
          tjob[j].region_held  = 1'b0;
          faults_seen++;
          r            = '0;
          r.queue      = QueueW'(tjob[j].queue);
          r.has_job    = 1'b1;
          r.cause      = CauseDrainTimeout;
          r.job_tag    = tjob[j].tag;
          push_frec(r);
          break;
        end
        if (tjob[j].live && tjob[j].aborted && drain && tjob[j].settle > 0) begin
          tjob[j].settle--;
          hold_busy[j] = 400;
        end
        if (pending && !drain && !busy) begin
          if (tjob[j].settle > 0) begin
            tjob[j].settle--;
          end else if (tjob[j].tries < retry_limit_model) begin
            tjob[j].retry_pend = 1'b1;
            job_retry.valid <= 1'b1;
            job_retry.job   <= JobW'(j);
            abort_mask[j]   <= 1'b0;
            tjob[j].aborted = 1'b0;
            tjob[j].abort_at = -1;
            retries_seen++;
          end else begin
            fault_rec_t r;
            job_fault.valid      <= 1'b1;
            job_fault.job        <= JobW'(j);
            job_fault.quarantine <= 1'b0;
            job_fault.cause      <= CauseResidue;
            job_fault.unit       <= UnitNtt;
            job_fault.step       <= 4'd1;
            job_fault.limb       <= '0;
            job_fault.detail     <= 64'(tjob[j].tag);
            abort_mask[j]        <= 1'b0;
            tjob[j].live         = 1'b0;
            tjob[j].region_held  = 1'b0;
            faults_seen++;
            r            = '0;
            r.queue      = QueueW'(tjob[j].queue);
            r.has_job    = 1'b1;
            r.cause      = CauseResidue;
            r.job_tag    = tjob[j].tag;
            r.ring_index = 16'(tjob[j].ring);
            push_frec(r);
          end
          break;
        end
      end

      // queue errors become fault records without a job, both ports in one cycle
      for (int p = 0; p < 2; p++) begin
        err_event_t ev;
        ev = (p == 0) ? desc_err : cpl_err;
        if (ev.valid) begin
          fault_rec_t r;
          check(!ev.has_job, "command processor events carry no job");
          check((ev.cause == CauseCplWrite) == (p == 1),
                $sformatf("queue event cause %0d on the %s port", ev.cause,
                          (p == 0) ? "descriptor" : "completion"));
          if (exp_err.size() > 0) begin
            exp_err_t e;
            e = exp_err.pop_front();
            check(int'(ev.queue) == e.queue && ev.cause == e.cause && ev.detail == 64'(e.detail),
                  $sformatf("queue event q%0d cause %0d detail %0d", ev.queue, ev.cause,
                            ev.detail));
          end else begin
            check(1'b0, $sformatf("unexpected queue event cause %0d", ev.cause));
          end
          r        = '0;
          r.queue  = ev.queue;
          r.cause  = ev.cause;
          r.unit   = UnitCmd;
          r.detail = ev.detail;
          push_frec(r);
        end
      end
      if (fault_pop && frec.size() > 0) frec.pop_front();
    end
  end

  // integrity status seen over APB
  logic [31:0] ecc_corr_cnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corr_cnt <= '0;
    end else if (ctr_clear.ecc_corr) begin
      ecc_corr_cnt <= '0;
    end else begin
      ecc_corr_cnt <= ecc_corr_cnt + 32'(ecc_corr);
    end
  end

  always_comb begin
    integ_status                = '0;
    integ_status.ecc_corr       = ecc_corr_cnt;
    integ_status.ecc_uncorr     = 32'h11;
    integ_status.job_err        = 32'h22;
    integ_status.retries        = 32'(retries_seen);
    integ_status.fault_count    = 6'(frec.size());
    integ_status.fault_overflow = 16'(frec_drop);
    integ_status.fault_head     = (frec.size() > 0) ? frec[0] : '0;
    integ_status.fault_push     = (frec_pushes != frec_pushes_q) || fault_push_force;
  end

  // ===========================================================================
  // Execution unit stand-ins
  // ===========================================================================

  typedef struct {
    step_cmd_t cmd;
    int        delay;
    bit        started;
    int        limbs;
    int        gap;
  } ustep_t;

  ustep_t uq [NumModels][$];
  int     unit_ready_pct;
  int     store_tail [NumJobs];
  int     store_tail_max = 10;

  // per entry dispatch history of the current attempt
  int next_step [NumJobs];
  bit started_s [NumJobs][MaxSteps];
  bit done_s [NumJobs][MaxSteps];
  int dispatched;

  function automatic int rec_unit(input logic [7:0] op);
    case (op)
      8'h01: return ExecLoad;
      8'h02: return ExecStore;
      8'h10, 8'h11: return ExecNtt;
      default: return -1;
    endcase
  endfunction

  function automatic void check_dispatch(input int u, input step_cmd_t c);
    int          j;
    int          s;
    dwords_t     w;
    logic [31:0] w0;
    int          prod;
    int          pages;
    j  = int'(c.job);
    s  = int'(c.step);
    check(tjob[j].live && int'(c.attempt) == tjob[j].attempt, $sformatf(
          "dispatch of live entry %0d attempt %0d", j, c.attempt));
    check(!abort_mask[j], "no dispatch of an aborted entry");
    check(s == next_step[j], $sformatf(
          "entry %0d step %0d in order (expected %0d)", j, s, next_step[j]));
    next_step[j] = s + 1;
    if (!desc_of.exists(tjob[j].tag)) begin
      check(1'b0, "dispatched job has a descriptor");
      return;
    end
    w = desc_of[tjob[j].tag];
    for (int i = 0; i < 16; i++) begin
      check(c.rec[i] == w[16*(s+1)+i], $sformatf("entry %0d step %0d record word %0d", j, s, i));
    end
    check(int'(c.queue) == tjob[j].queue, "command queue");
    check(int'(c.log_n) == int'(w[1][4:0]), "command log N");
    check(c.region_slots == w[2][7:0], "command region slots");
    check(c.window_base == {w[5][15:0], w[4]} && c.window_len_kib == w[6], "command window");
    w0 = w[16*(s+1)];
    check(rec_unit(w0[7:0]) == u, $sformatf("step %0d went to unit %0d", s, u));
    prod = int'(w0[11:8]);
    if (w0[12]) begin
      check(started_s[j][prod], $sformatf("entry %0d step %0d producer %0d started", j, s, prod));
      if (w0[13]) begin
        check(done_s[j][prod], $sformatf("entry %0d step %0d producer finished", j, s));
      end
    end
    if (w0[14]) begin
      for (int p = 0; p < s; p++) begin
        check(done_s[j][p], $sformatf("entry %0d step %0d barrier on step %0d", j, s, p));
      end
    end
    dispatched++;

    // regions of live jobs never overlap
    pages = int'(w[2][7:0]) << (int'(w[1][4:0]) - 12);
    if (!tjob[j].region_held) begin
      check(int'(c.region_base) + pages <= NumPages, "region inside the scratchpad");
      for (int k = 0; k < NumJobs; k++) begin
        if (k != j && tjob[k].live && tjob[k].region_held) begin
          check(!overlaps(int'(c.region_base), pages, tjob[k].region_base, tjob[k].region_pages),
                $sformatf("region of entry %0d overlaps entry %0d", j, k));
        end
      end
      tjob[j].region_held  = 1'b1;
      tjob[j].region_base  = int'(c.region_base);
      tjob[j].region_pages = pages;
    end else begin
      check(int'(c.region_base) == tjob[j].region_base, "region kept across steps and retries");
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_ready <= '0;
      unit_prog  <= '0;
      prog_query <= '0;
      unit_busy  <= '0;
      for (int u = 0; u < NumModels; u++) uq[u].delete();
      for (int j = 0; j < NumJobs; j++) begin
        store_tail[j] = 0;
        hold_busy[j]  = 0;
      end
    end else begin
      logic [NumExec-1:0][NumJobs-1:0] busy;
      busy = '0;

      if (job_start.valid) begin
        next_step[job_start.job] = 0;
        for (int s = 0; s < MaxSteps; s++) begin
          started_s[job_start.job][s] = 1'b0;
          done_s[job_start.job][s]    = 1'b0;
        end
      end

      for (int u = 0; u < NumModels; u++) begin
        unit_prog[u] <= '0;
        if (step_valid[u] && step_ready[u]) begin
          ustep_t st;
          check_dispatch(u, step_cmd);
          st.cmd     = step_cmd;
          st.delay   = 1 + int'($urandom_range(0, 6));
          st.started = 1'b0;
          st.limbs   = 0;
          st.gap     = int'($urandom_range(0, 4));
          uq[u].push_back(st);
        end

        // aborted entries are dropped without reports
        for (int i = uq[u].size() - 1; i >= 0; i--) begin
          if (abort_mask[uq[u][i].cmd.job]) uq[u].delete(i);
        end

        if (uq[u].size() > 0) begin
          int          j;
          int          s;
          logic [31:0] w0;
          int          limbs;
          bit          limb_sync;
          j         = int'(uq[u][0].cmd.job);
          s         = int'(uq[u][0].cmd.step);
          w0        = uq[u][0].cmd.rec[0];
          limbs     = int'(uq[u][0].cmd.rec[1][6:0]);
          limb_sync = w0[12] && !w0[13];
          if (!uq[u][0].started) begin
            if (uq[u][0].delay > 0) begin
              uq[u][0].delay--;
            end else begin
              uq[u][0].started = 1'b1;
              unit_prog[u].start <= '{
                valid: 1'b1,
                job: JobW'(j),
                attempt: uq[u][0].cmd.attempt,
                step: StepW'(s)
              };
              started_s[j][s] = 1'b1;
            end
          end else if (uq[u][0].gap > 0) begin
            uq[u][0].gap--;
          end else if (!limb_sync || int'(prog_count[u]) > uq[u][0].limbs) begin
            unit_prog[u].limb <= '{
              valid: 1'b1,
              job: JobW'(j),
              attempt: uq[u][0].cmd.attempt,
              step: StepW'(s)
            };
            uq[u][0].limbs++;
            uq[u][0].gap = int'($urandom_range(0, 5));
            if (uq[u][0].limbs == limbs) begin
              done_s[j][s] = 1'b1;
              if (u == ExecStore) store_tail[j] = 1 + int'($urandom_range(0, store_tail_max));
              uq[u].delete(0);
            end
          end
        end

        // limb sync producer query of the head step
        prog_query[u] <= '0;
        if (uq[u].size() > 0) begin
          prog_query[u].job  <= uq[u][0].cmd.job;
          prog_query[u].step <= StepW'(uq[u][0].cmd.rec[0][11:8]);
        end

        for (int i = 0; i < uq[u].size(); i++) busy[u][uq[u][i].cmd.job] = 1'b1;
        step_ready[u] <= (uq[u].size() < UnitDepth) && ($urandom_range(0, 99) < unit_ready_pct);
      end

      // the store engine holds an entry until its last writes are answered
      for (int j = 0; j < NumJobs; j++) begin
        if (store_tail[j] > 0) begin
          store_tail[j]--;
          busy[ExecStore][j] = 1'b1;
        end
        if (hold_busy[j] > 0) begin
          hold_busy[j]--;
          busy[ExecLoad][j] = 1'b1;
        end
      end
      unit_busy <= busy;
    end
  end

  // limb progress reaches the integrity unit one cycle after the report
  logic [NumJobs-1:0] limbs_seen;
  int                 last_live  [NumJobs];

  // an entry whose steps are done stays active while the store engine holds
  // it, from the third cycle on
  int                 tail_seen  [NumJobs];
  int                 tail_checked = 0;

  // and it is not active while no step of it runs and steps are left
  int                 idle_seen  [NumJobs];
  int                 idle_checked = 0;

  function automatic bit step_running(input int j);
    int n;
    if (!desc_of.exists(tjob[j].tag)) return 1'b0;
    n = int'(desc_of[tjob[j].tag][1][15:8]);
    for (int s = 0; s < n; s++) begin
      if (started_s[j][s] && !done_s[j][s]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit steps_all_done(input int j);
    int n;
    if (!desc_of.exists(tjob[j].tag)) return 1'b0;
    n = int'(desc_of[tjob[j].tag][1][15:8]);
    for (int s = 0; s < n; s++) begin
      if (!done_s[j][s]) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limbs_seen <= '0;
    end else begin
      logic [NumJobs-1:0] now;
      now = '0;
      for (int u = 0; u < NumExec; u++) begin
        if (unit_prog[u].limb.valid) now[unit_prog[u].limb.job] = 1'b1;
      end
      limbs_seen <= now;
      check(job_progress == limbs_seen, "job progress pulses follow limb reports");
      for (int j = 0; j < NumJobs; j++) begin
        if (tjob[j].live) last_live[j] = cycle;
        if (job_active[j]) begin
          check(cycle - last_live[j] <= 3, $sformatf("active entry %0d is live", j));
        end
        if (tjob[j].live && !tjob[j].aborted && !abort_mask[j] && unit_busy[ExecStore][j] &&
            steps_all_done(j)) begin
          tail_seen[j]++;
        end else begin
          tail_seen[j] = 0;
        end
        if (tail_seen[j] >= 3) begin
          check(job_active[j], $sformatf("entry %0d active while its writes are outstanding", j));
          tail_checked++;
        end
        if (tjob[j].live && desc_of.exists(tjob[j].tag) && !step_running(j) &&
            !steps_all_done(j)) begin
          idle_seen[j]++;
        end else begin
          idle_seen[j] = 0;
        end
        if (idle_seen[j] >= 3) begin
          check(!job_active[j], $sformatf("entry %0d inactive while no step runs", j));
          idle_checked++;
        end
      end
    end
  end

  // ===========================================================================
  // APB host
  // ===========================================================================

  task automatic apb_xfer(input logic wr, input logic [15:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic err);
    @(posedge clk);
    apb_req.psel    <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite  <= wr;
    apb_req.paddr   <= addr;
    apb_req.pwdata  <= wdata;
    apb_req.pstrb   <= '1;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    do begin
      @(posedge clk);
    end while (!apb_rsp.pready);
    rdata = apb_rsp.prdata;
    err   = apb_rsp.pslverr;
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit exp_err = 1'b0);
    logic [31:0] rd;
    logic        err;
    apb_xfer(1'b1, addr, data, rd, err);
    check(err == exp_err, $sformatf("write %h pslverr %0d expected %0d", addr, err, exp_err));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, input bit exp_err = 1'b0);
    logic err;
    apb_xfer(1'b0, addr, '0, data, err);
    check(err == exp_err, $sformatf("read %h pslverr %0d expected %0d", addr, err, exp_err));
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] exp, input string what);
    logic [31:0] d;
    rd(addr, d);
    check(d == exp, $sformatf("%s: read %h expected %h", what, d, exp));
  endtask

  function automatic logic [15:0] qreg(input int q, input logic [7:0] off);
    return 16'h100 + 16'(q * 'h40) + 16'(off);
  endfunction

  // ===========================================================================
  // Host operations
  // ===========================================================================

  task automatic queue_setup(input int q, input int dr_log, input int cr_log);
    dr_base[q] = 48'h0001_0000_0000 + 48'(q) * 48'h0100_0000;
    cr_base[q] = 48'h0002_0000_0000 + 48'(q) * 48'h0010_0000;
    dr_size[q] = 1 << dr_log;
    cr_size[q] = 1 << cr_log;
    dr_tail[q] = 0;
    cr_tail[q] = 0;
    cr_head[q] = 0;
    auto_cr[q] = 1'b1;
    wr(qreg(q, QCtrl), 32'h0);
    wr(qreg(q, QDrBaseLo), dr_base[q][31:0]);
    wr(qreg(q, QDrBaseHi), 32'(dr_base[q][47:32]));
    wr(qreg(q, QDrSize), 32'(dr_log));
    wr(qreg(q, QCrBaseLo), cr_base[q][31:0]);
    wr(qreg(q, QCrBaseHi), 32'(cr_base[q][47:32]));
    wr(qreg(q, QCrSize), 32'(cr_log));
    wr(qreg(q, QCtrl), 32'h1);
  endtask

  // place a descriptor at the ring tail, with the doorbell left to the caller
  task automatic put_desc(input int q, input dwords_t w, input exp_t e);
    logic [47:0] a;
    a = dr_base[q] + 48'(1024 * (dr_tail[q] % dr_size[q]));
    for (int b = 0; b < 16; b++) begin
      logic [511:0] d;
      for (int i = 0; i < 16; i++) d[32*i+:32] = w[16*b+i];
      mem[(a>>6)+48'(b)] = d;
    end
    desc_of[w[0]] = w;
    e.ring        = 16'(dr_tail[q]);
    exp_q[q].push_back(e);
    dr_tail[q]++;
  endtask

  task automatic doorbell(input int q);
    wr(qreg(q, QDrTail), 32'(dr_tail[q] & 'hFFFF));
  endtask

  // standard jobs with consecutive tags, then the doorbell
  task automatic submit_std(input int q, input logic [31:0] tag, input int count);
    dwords_t w;
    for (int n = 0; n < count; n++) begin
      std_job(w, tag + 32'(n), 12, 1, 4, 1'b0);
      put_desc(q, w, exp_ok(w[0], 0));
    end
    doorbell(q);
  endtask

  task automatic wait_cr_tail(input int q, input int count, input int limit);
    int t0;
    t0 = cycle;
    while (cr_tail[q] < count && cycle - t0 < limit) @(posedge clk);
  endtask

  function automatic logic [47:0] desc_addr(input int q, input int ring);
    return dr_base[q] + 48'(1024 * (ring % dr_size[q]));
  endfunction

  function automatic bit all_done();
    for (int q = 0; q < NumQueues; q++) begin
      if (exp_q[q].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // software consumes completions on queues that allow it
  task automatic service();
    for (int q = 0; q < NumQueues; q++) begin
      if (auto_cr[q] && cr_head[q] != cr_tail[q]) begin
        cr_head[q] = cr_tail[q];
        wr(qreg(q, QCrHead), 32'(cr_head[q] & 'hFFFF));
      end
    end
  endtask

  task automatic wait_done(input int limit, input string what);
    int t0;
    t0 = cycle;
    while (!all_done() && (cycle - t0) < limit) begin
      service();
      repeat (20) @(posedge clk);
    end
    check(all_done(), $sformatf("%s: all completions written", what));
    for (int q = 0; q < NumQueues; q++) begin
      if (exp_q[q].size() != 0) begin
        $display("  queue %0d still expects %0d records", q, exp_q[q].size());
        exp_q[q].delete();
      end
    end
    service();
  endtask

  task automatic wait_idle(input string what);
    logic [31:0] d;
    int          n;
    n = 0;
    do begin
      repeat (10) @(posedge clk);
      rd(RegStatus, d);
      n++;
    end while (!d[1] && n < 2000);
    check(d[1] && d[13:8] == '0, $sformatf("%s: job table empty", what));
  endtask

  task automatic write_modulus(input int m, input logic [31:0] q, input int k, input int max_log_n,
                               input bit valid);
    wr(RegModBase + 16'(16 * m) + 16'h0, q);
    wr(RegModBase + 16'(16 * m) + 16'h4, 32'h1234_0000 + 32'(m));
    wr(RegModBase + 16'(16 * m) + 16'h8, 32'(m & 1));
    wr(RegModBase + 16'(16 * m) + 16'hC, 32'(k) | (32'(max_log_n) << 8) | (32'(valid) << 16));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  bit registers_done;
  bit modtab_done;

  task automatic test_registers();
    logic [31:0] d;
    $display("-- registers");
    rd_check(RegId, 32'h565A_0001, "ID");
    wr(RegId, 32'h0, 1'b1);
    rd_check(RegCtrl, 32'h0, "CTRL reset");
    rd_check(RegRetryLimit, 32'h2, "RETRY_LIMIT reset");
    rd_check(RegWdog, 32'h0010_0000, "WDOG_DEFAULT reset");
    rd_check(RegDrain, 32'h0001_0000, "DRAIN_TIMEOUT reset");
    rd_check(RegStarve, 32'h0010_0000, "STARVE_LIMIT reset");
    rd_check(RegScrubInt, 32'h1000, "SCRUB_INTERVAL reset");
    rd_check(RegIrqStatus, 32'h1 << 15, "IRQ_STATUS after the first completion");
    wr(RegIrqStatus, 32'h1 << 15);
    rd_check(RegIrqStatus, 32'h0, "IRQ_STATUS cleared");
    rd_check(RegIrqEnable, 32'h0, "IRQ_ENABLE reset");
    rd_check(RegQueueFail, 32'h1 << 15, "QUEUE_FAILED after the first INVALID job");
    wr(RegQueueFail, 32'h1 << 15);
    rd_check(RegQueueFail, 32'h0, "QUEUE_FAILED cleared");
    rd_check(RegSeedAddr, 32'h0, "SEED_ADDR reset");
    rd(RegStatus, d);
    check(d == 32'h3, $sformatf("STATUS after clear %h", d));
    wr(RegStatus, 32'h0, 1'b1);

    // read-write fields
    wr(RegCtrl, 32'hFFFF_FFFF);
    #1;
    check(regs.scrub_en == 1'b1, "scrub enable after the write");
    rd_check(RegCtrl, 32'h1, "CTRL field");
    check(regs.scrub_en == 1'b1, "scrub enable fanned out");
    wr(RegCtrl, 32'h0);
    wr(RegScrubInt, 32'hFFFF_FFFF);
    rd_check(RegScrubInt, 32'h00FF_FFFF, "SCRUB_INTERVAL field");
    check(regs.scrub_interval == 24'hFF_FFFF, "scrub interval fanned out");
    wr(RegScrubInt, 32'h1000);
    wr(RegDrain, 32'h0000_0123);
    #1;
    check(regs.drain_timeout == 32'h123, "drain timeout fanned out");
    wr(RegDrain, 32'h0001_0000);
    wr(RegIrqEnable, 32'hFFFF_FFFF);
    rd_check(RegIrqEnable, 32'h0003_FFFF, "IRQ_ENABLE field");
    wr(RegIrqEnable, 32'h0);

    // unmapped, unaligned and read-only
    rd(16'h002C, d, 1'b1);
    check(d == '0, "unmapped read returns zero");
    wr(16'h002C, 32'h1, 1'b1);
    rd(16'h0068, d, 1'b1);
    rd(16'h0FFC, d, 1'b1);
    rd(16'h0006, d, 1'b1);
    rd(qreg(3, 8'h30), d, 1'b1);
    rd(RegModBase + 16'(16 * 60), d, 1'b1);
    rd(16'h2000, d, 1'b1);
    wr(RegFaultCount, 32'h0, 1'b1);
    wr(RegFaultRec0, 32'h0, 1'b1);
    wr(qreg(0, QDrHead), 32'h5, 1'b1);
    wr(qreg(0, QCrTail), 32'h5, 1'b1);
    wr(qreg(0, QStatus), 32'h5, 1'b1);

    // write-only and write-clear
    rd_check(RegFaultPop, 32'h0, "FAULT_POP reads zero");
    rd_check(RegSeedData, 32'h0, "SEED_DATA reads zero");
    rd_check(RegEccUncorr, 32'h11, "ECC_UNCORR from the integrity unit");
    rd_check(RegJobErr, 32'h22, "JOB_ERR from the integrity unit");
    fork
      begin
        wr(RegEccUncorr, 32'h0);
      end
      begin
        @(posedge ctr_clear.ecc_uncorr);
        check(!ctr_clear.ecc_corr && !ctr_clear.job_err && !ctr_clear.retry,
              "ECC_UNCORR write clears only its counter");
      end
    join

    // seed writes with address increment
    wr(RegSeedAddr, 32'h0000_C1FE);
    rd_check(RegSeedAddr, 32'h0000_01FE, "SEED_ADDR field");
    fork
      begin
        wr(RegSeedData, 32'hAAAA_0001);
        wr(RegSeedData, 32'hAAAA_0002);
      end
      begin
        @(posedge clk iff seed_wr.valid);
        check(seed_wr.addr == 14'h01FE && seed_wr.data == 32'hAAAA_0001, "first seed write");
        @(posedge clk iff seed_wr.valid);
        check(seed_wr.addr == 14'h01FF && seed_wr.data == 32'hAAAA_0002, "second seed write");
      end
    join
    rd_check(RegSeedAddr, 32'h0000_0200, "SEED_ADDR incremented");

    // queue registers
    wr(qreg(5, QDrBaseLo), 32'hFFFF_FFFF);
    rd_check(qreg(5, QDrBaseLo), 32'hFFFF_FC00, "DR_BASE_LO low bits zero");
    wr(qreg(5, QDrBaseHi), 32'hFFFF_FFFF);
    rd_check(qreg(5, QDrBaseHi), 32'h0000_FFFF, "DR_BASE_HI field");
    wr(qreg(5, QCrBaseLo), 32'hFFFF_FFFF);
    rd_check(qreg(5, QCrBaseLo), 32'hFFFF_FFC0, "CR_BASE_LO low bits zero");
    wr(qreg(5, QDrTail), 32'h1_0003);
    rd_check(qreg(5, QDrTail), 32'h3, "DR_TAIL field");
    wr(qreg(5, QCrHead), 32'h7);
    rd_check(qreg(5, QCrHead), 32'h7, "CR_HEAD field");
    wr(qreg(5, QDrSize), 32'h3);
    rd_check(qreg(5, QDrTail), 32'h0, "DR_SIZE_LOG clears DR_TAIL");
    wr(qreg(5, QCrSize), 32'hF2);
    rd_check(qreg(5, QCrSize), 32'h2, "CR_SIZE_LOG field");
    rd_check(qreg(5, QCrHead), 32'h0, "CR_SIZE_LOG clears CR_HEAD");
    wr(qreg(5, QCtrl), 32'h3);
    rd_check(qreg(5, QCtrl), 32'h1, "Q_CTRL reads ENABLE, CLEAR_STOP reads zero");
    wr(qreg(5, QDrBaseLo), 32'h0, 1'b1);
    wr(qreg(5, QDrSize), 32'h0, 1'b1);
    wr(qreg(5, QCrBaseHi), 32'h0, 1'b1);
    wr(qreg(5, QCrSize), 32'h0, 1'b1);
    rd_check(qreg(5, QDrSize), 32'h3, "refused write has no effect");
    wr(qreg(5, QDrTail), 32'h0);
    wr(qreg(5, QCrHead), 32'h0);
    wr(qreg(5, QCtrl), 32'h0);
    wr(qreg(5, QDrBaseLo), 32'h0);
    wr(qreg(5, QDrBaseHi), 32'h0);
    wr(qreg(5, QCrBaseLo), 32'h0);

    // modulus table fields
    write_modulus(7, 32'hFFFF_FFC1, 32, 15, 1'b1);
    rd_check(RegModBase + 16'h70, 32'hFFFF_FFC1, "MOD_Q");
    rd_check(RegModBase + 16'h74, 32'h1234_0007, "MOD_MU_LO");
    rd_check(RegModBase + 16'h78, 32'h1, "MOD_MU_HI");
    rd_check(RegModBase + 16'h7C, 32'h0001_0F20, "MOD_CFG");
    wr(RegModBase + 16'h78, 32'hFFFF_FFFE);
    rd_check(RegModBase + 16'h78, 32'h0, "MOD_MU_HI bit 0 only");
    rd_check(RegModBase + 16'h7C, 32'h0001_0F20, "MOD_CFG kept by MU_HI write");
    registers_done = 1'b1;
  endtask

  task automatic test_modtab();
    logic [31:0] d;
    $display("-- modulus lookups");
    for (int m = 0; m < NumModuli; m++) begin
      write_modulus(m, 32'h7FFF_0001 + 32'(2 * m), 31, (m == 50) ? 13 : 16, m != 55);
    end
    @(posedge clk);
    mod_rd_req[0] <= '{valid: 1'b1, index: 6'd9};
    mod_rd_req[2] <= '{valid: 1'b1, index: 6'd55};
    mod_rd_req[3] <= '{valid: 1'b1, index: 6'd62};
    @(posedge clk);
    mod_rd_req <= '0;
    #1;
    check(
      mod_rd_rsp[0].valid && !mod_rd_rsp[0].ded && mod_rd_rsp[0].entry.valid &&
          mod_rd_rsp[0].entry.q == 32'h7FFF_0013 && mod_rd_rsp[0].entry.k == 6'd31 &&
          mod_rd_rsp[0].entry.max_log_n == 5'd16 &&
          mod_rd_rsp[0].entry.mu == {1'b1, 32'h1234_0009},
      "lookup of modulus 9");
    check(mod_rd_rsp[2].valid && !mod_rd_rsp[2].entry.valid, "lookup of an invalid modulus");
    check(mod_rd_rsp[3].valid && !mod_rd_rsp[3].entry.valid, "lookup past the table");
    check(!mod_rd_rsp[1].valid, "no response without a request");

    // single and double errors injected into the stored code words
    dut.u_modtab.code_q[9].q[5] = ~dut.u_modtab.code_q[9].q[5];
    dut.u_modtab.code_q[10].mu[3] = ~dut.u_modtab.code_q[10].mu[3];
    dut.u_modtab.code_q[10].mu[30] = ~dut.u_modtab.code_q[10].mu[30];
    @(posedge clk);
    mod_rd_req[1] <= '{valid: 1'b1, index: 6'd9};
    mod_rd_req[4] <= '{valid: 1'b1, index: 6'd10};
    @(posedge clk);
    mod_rd_req <= '0;
    #1;
    check(!mod_rd_rsp[1].ded && mod_rd_rsp[1].entry.q == 32'h7FFF_0013, "single error corrected");
    check(mod_rd_rsp[4].ded, "double error flagged");
    check(ecc_corr == 8'd1, $sformatf("one correction counted, got %0d", ecc_corr));
    @(posedge clk);
    rd(RegEccCorr, d);
    check(d >= 32'd1, "ECC_CORR counts modulus table corrections");
    wr(RegEccCorr, 32'h0);
    rd_check(RegEccCorr, 32'h0, "ECC_CORR cleared by a write");
    write_modulus(9, 32'h7FFF_0013, 31, 16, 1'b1);
    write_modulus(10, 32'h7FFF_0015, 31, 16, 1'b1);

    // a seed-table double error clears VALID until MOD_CFG is written
    write_modulus(57, 32'h7FFF_0073, 31, 16, 1'b1);
    @(posedge clk);
    seed_ded <= '{valid: 1'b1, index: 6'd57};
    @(posedge clk);
    seed_ded <= '0;
    rd_check(RegModBase + 16'(16 * 57) + 16'hC, 32'h0000_101F, "seed error cleared VALID");
    modtab_done = 1'b1;
  endtask

  // ===========================================================================
  // State left by the register and modulus table tests
  // ===========================================================================

  // A test that runs alone sets this state up itself. Modulus 57 is written
  // invalid, as the seed-table double error of test_modtab leaves it.
  task automatic after_registers();
    if (registers_done) return;
    wr(RegIrqStatus, 32'h1 << 15);
    wr(RegQueueFail, 32'h1 << 15);
    registers_done = 1'b1;
  endtask

  task automatic after_modtab();
    after_registers();
    if (modtab_done) return;
    for (int m = 0; m < NumModuli; m++) begin
      write_modulus(m, 32'h7FFF_0001 + 32'(2 * m), 31, (m == 50) ? 13 : 16, (m != 55) && (m != 57));
    end
    modtab_done = 1'b1;
  endtask

  // every rule rejected with its number
  task automatic test_validation();
    int      q;
    dwords_t w;
    $display("-- validation rules");
    after_modtab();
    q = 2;
    queue_setup(q, 6, 5);

    // rule 1: log N outside 12 to 16
    std_job(w, 32'hA001, 12, 1, 4, 1'b0);
    w[1][4:0] = 5'd11;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd1));
    std_job(w, 32'hA011, 12, 1, 4, 1'b0);
    w[1][4:0] = 5'd17;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd1));

    // rule 2: no steps
    std_job(w, 32'hA002, 12, 1, 4, 1'b0);
    w[1][11:8] = 4'd0;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd2));

    // rule 3: no slots, or more than the scratchpad
    std_job(w, 32'hA003, 12, 1, 4, 1'b0);
    w[2] = 32'd0;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd3));
    std_job(w, 32'hA013, 16, 1, 4, 1'b0);
    w[2] = 32'(NumPages / 16 + 1);
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd3));

    // rule 4: reserved header fields
    std_job(w, 32'hA004, 12, 1, 4, 1'b0);
    w[9] = 32'h1;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd4));
    std_job(w, 32'hA014, 12, 1, 4, 1'b0);
    w[1][20] = 1'b1;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd4));

    // rule 5: window alignment and end
    std_job(w, 32'hA005, 12, 1, 4, 1'b0);
    w[4] = 32'h4000_0200;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd5));
    std_job(w, 32'hA015, 12, 1, 4, 1'b0);
    w[4] = 32'hFFFF_FC00;
    w[5] = 32'h0000_FFFF;
    w[6] = 32'd2;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd5));

    // rule 6: unit not in the build, unknown opcode; takes precedence over rule 7
    std_job(w, 32'hA006, 12, 1, 4, 1'b0);
    w[16*2] = (w[16*2] & ~32'hFF) | 32'h22;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd6));
    std_job(w, 32'hA016, 12, 1, 4, 1'b0);
    w[16*3] = (w[16*3] & ~32'hFF) | 32'h77;
    w[16*1+1] = (w[16*1+1] & ~32'h7F) | 32'd65;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd6));

    // rule 7: limb count
    std_job(w, 32'hA007, 12, 1, 4, 1'b0);
    w[16*2+1] = w[16*2+1] & ~32'h7F;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd7));

    // rule 8: moduli past 59, invalid, or MAX_LOG_N below log N
    std_job(w, 32'hA008, 12, 3, 12, 1'b0);
    w[16*1+1] = 32'd3 | (32'd58 << 8);
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd8));
    std_job(w, 32'hA018, 12, 2, 8, 1'b0);
    w[16*3+1] = 32'd2 | (32'd54 << 8);
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd8));
    std_job(w, 32'hA028, 14, 1, 4, 1'b0);
    w[16*1+1] = 32'd1 | (32'd50 << 8);
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd8));
    std_job(w, 32'hA038, 13, 1, 4, 1'b0);
    w[16*1+1] = 32'd1 | (32'd50 << 8);
    desc_seal(w);
    put_desc(q, w, exp_ok(w[0], 0));
    std_job(w, 32'hA048, 12, 1, 4, 1'b0);
    w[16*1+1] = 32'd1 | (32'd57 << 8);
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd8));

    // rule 9: producer not lower than the step
    std_job(w, 32'hA009, 12, 1, 4, 1'b0);
    w[16*2] = step_w0(2, 2, 1'b1, 1'b1, 1'b0);
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd9));
    std_job(w, 32'hA019, 12, 1, 4, 1'b0);
    w[16*1] = step_w0(1, 0, 1'b1, 1'b0, 1'b0);
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd9));

    // rule 10: NTT slots past the region
    std_job(w, 32'hA00A, 12, 2, 6, 1'b0);
    put_rec(w, 1, ntt_rec(8'h11, 2, 0, 0, 2, 5, 0, 0, 1'b1, 1'b0, 1'b0));
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd10));
    std_job(w, 32'hA01A, 13, 1, 3, 1'b0);
    put_rec(w, 1, ntt_rec(8'h10, 1, 0, 0, 0, 1, 3, 0, 1'b1, 1'b0, 1'b0));
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd10));

    // rule 11: slot overlaps, in place with and without a second temporary
    std_job(w, 32'hA00B, 12, 2, 8, 1'b0);
    put_rec(w, 1, ntt_rec(8'h10, 2, 0, 0, 2, 1, 0, 0, 1'b1, 1'b0, 1'b0));
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd11));
    std_job(w, 32'hA01B, 12, 2, 8, 1'b0);
    put_rec(w, 1, ntt_rec(8'h10, 2, 0, 1, 4, 4, 0, 0, 1'b1, 1'b0, 1'b0));
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd11));
    std_job(w, 32'hA02B, 14, 1, 3, 1'b0);
    put_rec(w, 1, ntt_rec(8'h10, 1, 0, 0, 0, 1, 1, 0, 1'b1, 1'b0, 1'b0));
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd11));
    std_job(w, 32'hA03B, 13, 1, 3, 1'b0);
    put_rec(w, 1, ntt_rec(8'h11, 1, 0, 0, 0, 1, 2, 0, 1'b1, 1'b0, 1'b0));
    desc_seal(w);
    put_desc(q, w, exp_ok(w[0], 0));
    std_job(w, 32'hA04B, 15, 1, 2, 1'b0);
    put_rec(w, 1, ntt_rec(8'h10, 1, 0, 0, 0, 1, 0, 0, 1'b1, 1'b0, 1'b0));
    desc_seal(w);
    put_desc(q, w, exp_ok(w[0], 0));

    // rule 12: address quads
    std_job(w, 32'hA00C, 12, 1, 4, 1'b0);
    w[16*1+2] = 32'h6;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd12));
    std_job(w, 32'hA01C, 12, 1, 4, 1'b0);
    w[16*3+2] = 32'h8;
    w[16*3+11] = 32'd16;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd12));
    std_job(w, 32'hA02C, 12, 1, 4, 1'b0);
    w[16*1+2] = 32'h4;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd12));
    std_job(w, 32'hA03C, 12, 1, 4, 1'b0);
    w[16*1+2] = 32'h2;
    w[16*1+7] = 32'd8;
    desc_seal(w);
    put_desc(q, w, exp_ok(w[0], 0));

    // rule 13: memory base alignment and reserved record fields
    std_job(w, 32'hA00D, 12, 1, 4, 1'b0);
    w[16*3+3] = 32'h4000_0040;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd13));
    std_job(w, 32'hA01D, 12, 1, 4, 1'b0);
    w[16*2+9] = 32'h1;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd13));
    std_job(w, 32'hA02D, 12, 1, 4, 1'b0);
    w[16*1+15] = 32'h1;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd13));
    std_job(w, 32'hA03D, 12, 1, 4, 1'b0);
    w[16*3] = w[16*3] | 32'h0001_0000;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd13));

    // rule 14: a LOAD extent over the write window
    std_job(w, 32'hA00E, 12, 1, 4, 1'b0);
    w[16*1+12] = 32'h4000_0000 + 32'd1024 * 1023;
    w[16*1+13] = 32'h0;
    desc_seal(w);
    put_desc(q, w, exp_status(w[0], 0, StatusInvalid, 8'd14));
    std_job(w, 32'hA01E, 12, 1, 4, 1'b0);
    w[16*1+12] = 32'h3FFF_FC00;
    w[16*1+14] = 32'd1;
    desc_seal(w);
    put_desc(q, w, exp_ok(w[0], 0));

    // records past the step count are covered by the checksum only
    std_job(w, 32'hA0FF, 12, 1, 4, 1'b0);
    w[16*10] = 32'hDEAD_BEEF;
    desc_seal(w);
    put_desc(q, w, exp_ok(w[0], 0));

    doorbell(q);
    wait_done(200000, "validation");
    rd_check(RegQueueFail, 32'h1 << q, "QUEUE_FAILED after INVALID retirements");
    wr(RegQueueFail, 32'h1 << q);
    rd_check(RegQueueFail, 32'h0, "QUEUE_FAILED cleared");
    wait_idle("validation");
  endtask

  // four queues with WAIT_PREV chains and one DEPENDENCY
  task automatic test_wait_prev();
    dwords_t w;
    $display("-- queues with WAIT_PREV");
    after_modtab();
    for (int q = 8; q < 12; q++) queue_setup(q, 4, 4);
    for (int n = 0; n < 12; n++) begin
      for (int q = 8; q < 12; q++) begin
        std_job(w, 32'hB000 + 32'(q * 256 + n), 12 + (n % 3), 1 + (n % 2),
                3 * (1 + (n % 2)) + (n % 3), (n % 3) == 2);
        put_desc(q, w, exp_ok(w[0], 0));
      end
      if (n % 4 == 3) begin
        for (int q = 8; q < 12; q++) doorbell(q);
        repeat (int'($urandom_range(10, 300))) @(posedge clk);
      end
    end
    wait_done(400000, "wait_prev");

    // a failed predecessor turns a WAIT_PREV job into DEPENDENCY
    std_job(w, 32'hB900, 12, 1, 4, 1'b0);
    w[1][4:0] = 5'd20;
    desc_seal(w);
    put_desc(9, w, exp_status(w[0], 0, StatusInvalid, 8'd1));
    std_job(w, 32'hB901, 12, 1, 4, 1'b0);
    put_desc(9, w, exp_ok(w[0], 0));
    std_job(w, 32'hB902, 12, 1, 4, 1'b1);
    put_desc(9, w, exp_status(w[0], 0, StatusDependency, 8'd0));
    std_job(w, 32'hB903, 12, 1, 4, 1'b0);
    put_desc(9, w, exp_ok(w[0], 0));
    doorbell(9);
    wait_done(100000, "dependency");
    rd_check(RegQueueFail, 32'h1 << 9, "QUEUE_FAILED of the dependency queue");
    wr(RegQueueFail, 32'hFFFF);

    // after software clears QUEUE_FAILED a WAIT_PREV job runs
    std_job(w, 32'hB904, 12, 1, 4, 1'b1);
    put_desc(9, w, exp_ok(w[0], 0));
    doorbell(9);
    wait_done(100000, "wait_prev after clear");
    rd_check(RegQueueFail, 32'h0, "QUEUE_FAILED stays clear");
    wait_idle("wait_prev");

    // a DEPENDENCY in queue 0 leaves the jobs of other queues alone
    queue_setup(0, 4, 4);
    for (int n = 0; n < 6; n++) begin
      for (int q = 8; q < 12; q++) begin
        std_job(w, 32'hBA00 + 32'(q * 256 + n), 13, 2, 6, 1'b0);
        put_desc(q, w, exp_ok(w[0], 0));
      end
    end
    for (int q = 8; q < 12; q++) doorbell(q);
    repeat (200) @(posedge clk);
    std_job(w, 32'hBB00, 12, 1, 4, 1'b0);
    w[1][4:0] = 5'd20;
    desc_seal(w);
    put_desc(0, w, exp_status(w[0], 0, StatusInvalid, 8'd1));
    for (int n = 1; n < 4; n++) begin
      std_job(w, 32'hBB00 + 32'(n), 12, 1, 4, 1'b1);
      put_desc(0, w, exp_status(w[0], 0, StatusDependency, 8'd0));
    end
    doorbell(0);
    wait_done(400000, "dependency beside other queues");
    wr(RegQueueFail, 32'hFFFF);
    wait_idle("dependency beside other queues");
  endtask

  // every job-table entry can be taken after a DEPENDENCY in queue 0
  task automatic test_full_table();
    dwords_t     w;
    logic [31:0] d;
    int          n;
    $display("-- full job table");
    after_modtab();

    // a DEPENDENCY in queue 0 while every other entry is free
    queue_setup(0, 2, 2);
    std_job(w, 32'h6000_1000, 12, 1, 4, 1'b0);
    w[1][4:0] = 5'd20;
    desc_seal(w);
    put_desc(0, w, exp_status(w[0], 0, StatusInvalid, 8'd1));
    std_job(w, 32'h6000_1001, 12, 1, 4, 1'b1);
    put_desc(0, w, exp_status(w[0], 0, StatusDependency, 8'd0));
    doorbell(0);
    wait_done(100000, "dependency in an empty table");
    wr(RegQueueFail, 32'hFFFF);
    wait_idle("dependency in an empty table");

    // the same with the two lowest entries held by stalled jobs of queue 1
    unit_ready_pct = 0;
    queue_setup(1, 2, 2);
    for (int k = 0; k < 2; k++) begin
      std_job(w, 32'h6000_1100 + 32'(k), 12, 1, 4, 1'b0);
      put_desc(1, w, exp_ok(w[0], 0));
    end
    doorbell(1);
    n = 0;
    do begin
      repeat (10) @(posedge clk);
      rd(RegStatus, d);
      n++;
    end while (d[13:8] != 6'd2 && n < 500);
    check(d[13:8] == 6'd2, "two stalled jobs hold their entries");
    queue_setup(0, 2, 2);
    std_job(w, 32'h6000_1002, 12, 1, 4, 1'b0);
    w[1][4:0] = 5'd20;
    desc_seal(w);
    put_desc(0, w, exp_status(w[0], 0, StatusInvalid, 8'd1));
    std_job(w, 32'h6000_1003, 12, 1, 4, 1'b1);
    put_desc(0, w, exp_status(w[0], 0, StatusDependency, 8'd0));
    doorbell(0);
    n = 0;
    while (exp_q[0].size() != 0 && n < 5000) begin
      service();
      repeat (20) @(posedge clk);
      n++;
    end
    check(exp_q[0].size() == 0, "dependency beside stalled jobs retired");
    unit_ready_pct = 100;
    wait_done(100000, "dependency beside stalled jobs");
    wr(RegQueueFail, 32'hFFFF);
    wait_idle("dependency beside stalled jobs");

    unit_ready_pct = 0;
    for (int q = 0; q < NumQueues; q++) queue_setup(q, 2, 2);
    for (int q = 0; q < NumQueues; q++) begin
      for (int k = 0; k < 3; k++) begin
        std_job(w, 32'h6000_0000 + 32'(q * 16 + k), 12, 1, 4, 1'b0);
        put_desc(q, w, exp_ok(w[0], 0));
      end
      doorbell(q);
    end

    // with the units stalled every entry is held until the table is full
    n = 0;
    do begin
      repeat (10) @(posedge clk);
      rd(RegStatus, d);
      n++;
    end while (d[13:8] != 6'(NumJobs) && n < 500);
    check(d[13:8] == 6'(NumJobs), "every job-table entry taken");

    unit_ready_pct = 100;
    wait_done(400000, "full job table");
    wait_idle("full job table");

    // later tests count fetches of ring slots that this one used as well
    desc_fetch_count.delete();
  endtask

  // a small completion ring that wraps, and is held full
  task automatic test_cpl_ring();
    logic [31:0] d;
    int          t0;
    $display("-- completion ring wrap and full");
    after_modtab();
    queue_setup(1, 4, 1);
    queue_setup(6, 4, 4);
    auto_cr[1] = 1'b0;
    submit_std(1, 32'hC100, 6);
    wait_cr_tail(1, 2, 50000);
    repeat (3000) @(posedge clk);
    check(cr_tail[1] == 2, "completion ring of two entries full after two records");
    rd_check(qreg(1, QCrTail), 32'h2, "CR_TAIL at ring size");
    rd(qreg(1, QStatus), d);
    check(d[20:16] == 5'd4, $sformatf("completed jobs held in the table: %0d", d[20:16]));

    // the other queue keeps completing
    submit_std(6, 32'hC600, 4);
    t0 = cycle;
    while (exp_q[6].size() != 0 && cycle - t0 < 50000) @(posedge clk);
    check(exp_q[6].size() == 0, "queue 6 completes while queue 1 is full");

    // software frees one record at a time
    for (int k = 0; k < 4; k++) begin
      cr_head[1]++;
      wr(qreg(1, QCrHead), 32'(cr_head[1]));
      wait_cr_tail(1, 3 + k, 20000);
      repeat (200) @(posedge clk);
      check(cr_tail[1] == 3 + k, $sformatf("one record per freed entry (%0d)", cr_tail[1]));
    end
    rd_check(qreg(1, QDrHead), 32'h6, "DR_HEAD after all retirements");
    check(mem_rd(cr_base[1]) [31:0] == 32'hC104 && mem_rd(cr_base[1] + 64) [31:0] == 32'hC105,
          "completion ring wrapped over its two entries");
    rd(RegIrqStatus, d);
    check(d[1] && d[6], "IRQ_STATUS.CPL of both queues");
    auto_cr[1] = 1'b1;
    service();
    wait_idle("completion ring");
  endtask

  // interrupt timing, W1C against a set, CR_HEAD against an acknowledgement
  task automatic test_irq_cycles();
    logic [31:0] d;
    int          t0;
    $display("-- interrupt and register cycles");
    after_modtab();
    wr(RegIrqStatus, 32'hFFFF_FFFF);
    wr(RegIrqEnable, 32'h1 << 16);

    // cause in cycle c: IRQ_STATUS from c+1, irq_o from c+2
    @(posedge clk);
    fault_push_force <= 1'b1;
    @(posedge clk);
    fault_push_force <= 1'b0;
    #1;
    check(!irq, "irq_o low in the cycle after the cause");
    @(posedge clk);
    #1;
    check(irq, "irq_o high two cycles after the cause");

    // a clear at the edge that sets the bit leaves it set
    fork
      wr(RegIrqStatus, 32'h1 << 16);
      begin
        repeat (2) @(posedge clk);
        fault_push_force <= 1'b1;
        @(posedge clk);
        fault_push_force <= 1'b0;
      end
    join
    repeat (3) @(posedge clk);
    #1;
    check(irq, "irq_o stays high when the clear meets a set");
    rd(RegIrqStatus, d);
    check(d[16], "IRQ_STATUS.FAULT kept when the clear meets a set");

    // a plain clear: irq_o falls two cycles after the access phase
    wr(RegIrqStatus, 32'h1 << 16);
    #1;
    check(irq, "irq_o high in the cycle after the clearing access");
    @(posedge clk);
    #1;
    check(!irq, "irq_o low two cycles after the clearing access");
    wr(RegIrqEnable, 32'h0);

    // CR_HEAD written at the edge that takes an acknowledgement
    queue_setup(2, 4, 1);
    auto_cr[2] = 1'b0;
    submit_std(2, 32'hB200, 1);
    wait_cr_tail(2, 1, 50000);
    cpl_hold = 1'b1;
    submit_std(2, 32'hB201, 2);
    t0 = cycle;
    while (!(cpl_pend.size() == 1 && cpl_pend[0].wait_cycles == 0) && cycle - t0 < 50000) begin
      @(posedge clk);
    end
    check(cpl_pend.size() == 1, "second record waits for its response");
    cr_head[2] = 1;
    fork
      wr(qreg(2, QCrHead), 32'h1);
      begin
        // the response is driven at the access edge and taken at the next one
        @(posedge clk);
        cpl_hold <= 1'b0;
      end
    join
    rd_check(qreg(2, QCrHead), 32'h1, "CR_HEAD written at the acknowledgement");
    rd_check(qreg(2, QCrTail), 32'h2, "CR_TAIL advanced at the acknowledgement");
    wait_cr_tail(2, 3, 20000);
    check(cr_tail[2] == 3, "third record written once the new CR_HEAD leaves room");
    cpl_hold = 1'b0;
    auto_cr[2] = 1'b1;
    service();
    wait_idle("interrupt and register cycles");
  endtask

  // a queue holding entries leaves one for every queue holding none
  task automatic test_reservation();
    dwords_t     w;
    logic [31:0] d;
    int          t0;
    $display("-- entry reservation");
    after_modtab();
    queue_setup(0, 5, 0);
    queue_setup(3, 5, 4);
    auto_cr[0] = 1'b0;
    for (int n = 0; n < 24; n++) begin
      std_job(w, 32'hD000 + 32'(n), 12, 1, 3, 1'b0);
      put_desc(0, w, exp_ok(w[0], 0));
    end
    doorbell(0);
    repeat (20000) @(posedge clk);
    rd(qreg(0, QStatus), d);
    check(d[20:16] == 5'(NumJobs - (NumQueues - 1)), $sformatf(
          "queue 0 holds %0d entries, limit %0d", d[20:16], NumJobs - NumQueues + 1));
    rd(RegStatus, d);
    check(d[13:8] == 6'(NumJobs - (NumQueues - 1)), "jobs in the table");

    std_job(w, 32'hD300, 12, 1, 3, 1'b0);
    put_desc(3, w, exp_ok(w[0], 0));
    doorbell(3);
    t0 = cycle;
    while (exp_q[3].size() != 0 && cycle - t0 < 50000) @(posedge clk);
    check(exp_q[3].size() == 0, "another queue still gets an entry");

    auto_cr[0] = 1'b1;
    for (int k = 0; k < 24; k++) begin
      cr_head[0] = cr_tail[0];
      wr(qreg(0, QCrHead), 32'(cr_head[0]));
      repeat (300) @(posedge clk);
    end
    wait_done(100000, "reservation");
    wait_idle("reservation");
  endtask

  // completion write errors: rewrite, then stop and CLEAR_STOP
  task automatic test_cpl_errors();
    dwords_t     w;
    logic [31:0] d;
    int          t0;
    $display("-- completion write errors");
    after_modtab();
    queue_setup(4, 4, 4);
    wr(RegIrqEnable, 32'h1 << 17);
    cpl_fail_left[4] = 2;
    std_job(w, 32'hE000, 12, 1, 4, 1'b0);
    put_desc(4, w, exp_ok(w[0], 0));
    doorbell(4);
    wait_done(50000, "completion rewrite");
    check(cpl_fail_left[4] == 0, "both completion write errors injected");
    rd(qreg(4, QStatus), d);
    check(!d[0], "queue running after rewrites");

    cpl_fail_left[4] = 3;
    std_job(w, 32'hE001, 12, 1, 4, 1'b0);
    put_desc(4, w, exp_ok(w[0], 0));
    std_job(w, 32'hE002, 12, 1, 4, 1'b0);
    put_desc(4, w, exp_ok(w[0], 0));
    exp_err.push_back('{queue: 4, cause: CauseCplWrite, detail: 1});
    doorbell(4);
    t0 = cycle;
    while (cpl_fail_left[4] != 0 && cycle - t0 < 50000) @(posedge clk);
    check(cpl_fail_left[4] == 0, "three completion write errors injected");
    repeat (500) @(posedge clk);
    rd(qreg(4, QStatus), d);
    check(d[0] && d[15:8] == CauseCplWrite, $sformatf("queue stopped with CPL_WRITE (%h)", d));
    check(exp_q[4].size() == 2, "no retirement while stopped");
    check(exp_err.size() == 0, "CPL_WRITE event sent");
    check(irq, "interrupt on queue stop");
    rd(RegFaultCount, d);
    check(d[5:0] >= 6'd1, "fault record pushed");
    rd(RegFaultRec0, d);
    check(d[3:0] == 4'd4 && d[4] == 1'b0 && d[15:8] == CauseCplWrite, "head fault record");
    rd(RegIrqStatus, d);
    check(d[16] && d[17], "IRQ_STATUS.FAULT and QSTOP set");
    wr(RegIrqStatus, 32'h1 << 16);
    wr(RegFaultPop, 32'h0);
    wr(RegIrqStatus, 32'h1 << 17);
    repeat (2) @(posedge clk);
    check(!irq, "interrupt cleared");
    wr(RegIrqEnable, 32'h0);
    wr(qreg(4, QCtrl), 32'h3);
    wait_done(50000, "completion after CLEAR_STOP");
    rd(qreg(4, QStatus), d);
    check(d[7:0] == 8'h0, "queue running after CLEAR_STOP");
    wait_idle("completion errors");
  endtask

  // descriptor read errors and checksum errors
  task automatic test_desc_errors();
    dwords_t     w;
    logic [31:0] d;
    int          t0;
    $display("-- descriptor errors");
    after_modtab();
    queue_setup(7, 3, 4);
    std_job(w, 32'hF000, 12, 1, 4, 1'b0);
    put_desc(7, w, exp_ok(w[0], 0));
    desc_bad_left[desc_addr(7, 0)] = 2;
    std_job(w, 32'hF001, 12, 1, 4, 1'b0);
    put_desc(7, w, exp_ok(w[0], 0));
    desc_err_left[desc_addr(7, 1)] = 1;
    doorbell(7);
    wait_done(50000, "refetch within the limit");
    check(desc_bad_left[desc_addr(7, 0)] == 0 && desc_err_left[desc_addr(7, 1)] == 0,
          "descriptor checksum and read errors injected");
    check(desc_fetch_count[desc_addr(7, 0)] == 3 && desc_fetch_count[desc_addr(7, 1)] == 2,
          "descriptors fetched again");

    // exhausted: the queue stops, the rest of the ring waits
    std_job(w, 32'hF002, 12, 1, 4, 1'b0);
    put_desc(7, w, exp_ok(w[0], 0));
    desc_bad_left[desc_addr(7, 2)] = 3;
    std_job(w, 32'hF003, 12, 1, 4, 1'b0);
    put_desc(7, w, exp_ok(w[0], 0));
    exp_err.push_back('{queue: 7, cause: CauseDescChecksum, detail: 2});
    doorbell(7);
    t0 = cycle;
    while (desc_bad_left[desc_addr(7, 2)] != 0 && cycle - t0 < 50000) @(posedge clk);
    check(desc_bad_left[desc_addr(7, 2)] == 0, "three descriptor checksum errors injected");
    repeat (1000) @(posedge clk);
    rd(qreg(7, QStatus), d);
    check(d[0] && d[15:8] == CauseDescChecksum, $sformatf("queue stopped, DESC_CHECKSUM (%h)", d));
    check(exp_q[7].size() == 2, "stopped descriptor neither admitted nor retired");
    wr(qreg(7, QCtrl), 32'h3);
    wait_done(50000, "descriptor after CLEAR_STOP");

    // read errors exhausted with RETRY_LIMIT 0
    wr(RegRetryLimit, 32'h0);
    retry_limit_model = 0;
    std_job(w, 32'hF004, 12, 1, 4, 1'b0);
    put_desc(7, w, exp_ok(w[0], 0));
    desc_err_left[desc_addr(7, 4)] = 1;
    exp_err.push_back('{queue: 7, cause: CauseDescRead, detail: 4});
    doorbell(7);
    t0 = cycle;
    while (desc_err_left[desc_addr(7, 4)] != 0 && cycle - t0 < 50000) @(posedge clk);
    check(desc_err_left[desc_addr(7, 4)] == 0, "descriptor read error injected");
    repeat (500) @(posedge clk);
    rd(qreg(7, QStatus), d);
    check(d[0] && d[15:8] == CauseDescRead, "queue stopped, DESC_READ");
    wr(RegRetryLimit, 32'h2);
    retry_limit_model = 2;
    wr(qreg(7, QCtrl), 32'h3);
    wait_done(50000, "read error after CLEAR_STOP");
    check(exp_err.size() == 0, "descriptor events sent");
    wait_idle("descriptor errors");
  endtask

  // aborts: retry to OK, and retries exhausted to FAULT
  task automatic test_aborts();
    dwords_t w;
    exp_t    e;
    $display("-- abort, retry and fault");
    after_modtab();
    queue_setup(12, 4, 4);
    queue_setup(13, 4, 4);

    std_job(w, 32'h1200, 12, 2, 6, 1'b0);
    abort_plan[w[0]] = 1;
    e = exp_ok(w[0], 0);
    e.attempts = 2;
    put_desc(12, w, e);

    std_job(w, 32'h1201, 13, 1, 4, 1'b0);
    abort_plan[w[0]] = 3;
    e = exp_status(w[0], 0, StatusFault, 8'd0);
    e.attempts = 3;
    e.cause    = CauseResidue;
    e.unit     = UnitNtt;
    e.step     = 4'd1;
    e.detail   = 64'h1201;
    put_desc(12, w, e);

    std_job(w, 32'h1202, 12, 1, 4, 1'b1);
    put_desc(12, w, exp_status(w[0], 0, StatusDependency, 8'd0));

    std_job(w, 32'h1300, 12, 2, 6, 1'b0);
    abort_close[w[0]] = 2;
    e = exp_ok(w[0], 0);
    e.attempts = 3;
    put_desc(13, w, e);

    std_job(w, 32'h1301, 12, 1, 4, 1'b0);
    put_desc(13, w, exp_ok(w[0], 0));

    std_job(w, 32'h1302, 12, 1, 4, 1'b0);
    abort_plan[w[0]] = 1;
    drain_plan[w[0]] = 1;
    e = exp_status(w[0], 0, StatusFault, 8'd0);
    e.attempts = 1;
    e.cause    = CauseDrainTimeout;
    e.unit     = UnitStore;
    e.step     = 4'd2;
    e.detail   = 64'h1302;
    put_desc(13, w, e);

    std_job(w, 32'h1303, 12, 1, 4, 1'b0);
    put_desc(13, w, exp_ok(w[0], 0));

    doorbell(12);
    doorbell(13);
    wait_done(200000, "aborts");
    check(faults_seen == 2, "two jobs faulted");
    wr(RegQueueFail, 32'hFFFF);
    wait_idle("aborts");
  endtask

  // a job needing the whole scratchpad is admitted once STARVE_LIMIT has passed
  task automatic test_starve();
    dwords_t w;
    int      left;
    $display("-- starvation limit");
    after_modtab();
    queue_setup(14, 6, 6);
    queue_setup(5, 2, 2);
    wr(RegStarve, 32'd300);
    unit_ready_pct = 30;
    for (int n = 0; n < 60; n++) begin
      std_job(w, 32'h3E00 + 32'(n), 12, 2, 6, 1'b0);
      put_desc(14, w, exp_ok(w[0], 0));
    end
    doorbell(14);
    repeat (300) @(posedge clk);
    std_job(w, 32'h3500, 16, 1, NumPages / 16, 1'b0);
    put_desc(5, w, exp_ok(w[0], 0));
    doorbell(5);
    while (exp_q[5].size() != 0 && exp_q[14].size() != 0) begin
      service();
      repeat (20) @(posedge clk);
    end
    left = exp_q[14].size();
    check(exp_q[5].size() == 0 && left > 0, $sformatf(
          "whole-scratchpad job admitted while the other queue still had %0d", left));
    wait_done(400000, "starvation");
    unit_ready_pct = 100;
    wr(RegStarve, 32'h0010_0000);
    wait_idle("starvation");
  endtask

  // the store engine holds every job for hundreds of cycles after its last
  // limb, as for a B response that is late
  task automatic test_store_tail();
    int checked;
    $display("-- writes outstanding after the last limb");
    after_modtab();
    queue_setup(6, 3, 3);
    checked        = tail_checked;
    store_tail_max = 400;
    submit_std(6, 32'h6A00, 6);
    wait_done(100000, "writes outstanding");
    store_tail_max = 10;
    wait_idle("writes outstanding");
    check(tail_checked - checked > 6 * 20, $sformatf(
          "entries active through %0d cycles of outstanding writes", tail_checked - checked));
    check(idle_checked > 100, $sformatf("entries inactive through %0d cycles without a step",
                                        idle_checked));
  endtask

  // random traffic on many queues with backpressure everywhere
  task automatic test_random();
    dwords_t w;
    exp_t    e;
    $display("-- random traffic");
    after_modtab();
    desc_ready_pct = 60;
    cpl_ready_pct  = 50;
    unit_ready_pct = 60;
    for (int q = 0; q < NumQueues; q++) queue_setup(q, 2 + q % 3, 1 + q % 4);
    for (int n = 0; n < 120; n++) begin
      int q;
      int log_n;
      int limbs;
      q     = int'($urandom_range(0, NumQueues - 1));
      log_n = int'($urandom_range(12, 14));
      limbs = int'($urandom_range(1, 3));
      std_job(w, 32'h5000_0000 + 32'(n), log_n, limbs, 3 * limbs + int'($urandom_range(0, 2)),
              $urandom_range(0, 3) == 0);
      e = exp_ok(w[0], 0);
      if ($urandom_range(0, 9) == 0) begin
        abort_plan[w[0]] = 1;
        e.attempts = 2;
      end
      put_desc(q, w, e);
      if (dr_tail[q] - cr_tail[q] >= dr_size[q]) begin
        doorbell(q);
        while (dr_tail[q] - cr_tail[q] >= dr_size[q]) begin
          service();
          repeat (50) @(posedge clk);
        end
      end
      if ($urandom_range(0, 3) == 0) doorbell(q);
    end
    for (int q = 0; q < NumQueues; q++) doorbell(q);
    wait_done(1000000, "random");
    desc_ready_pct = 100;
    cpl_ready_pct  = 100;
    unit_ready_pct = 100;
    wait_idle("random");
  endtask

  // reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset();
    dwords_t     w;
    logic [31:0] d;
    logic        err;
    $display("-- reset under traffic");
    after_modtab();
    queue_setup(10, 3, 3);
    for (int n = 0; n < 6; n++) begin
      std_job(w, 32'h7000 + 32'(n), 12, 2, 6, 1'b0);
      put_desc(10, w, exp_ok(w[0], 0));
    end
    doorbell(10);
    repeat (400) @(posedge clk);
    #2;
    rst_n = 1'b0;
    #1;
    check(
      !apb_rsp.pready && !irq && !desc_req.valid && !cpl_req.valid && (step_valid == '0) &&
          !job_start.valid && !close_req.valid && !desc_err.valid && !cpl_err.valid,
      "outputs idle while in reset");
    exp_q[10].delete();
    exp_err.delete();
    frec.delete();
    spad_clear_done = 1'b0;
    repeat (3) @(posedge clk);
    fork
      begin
        apb_xfer(1'b0, RegId, '0, d, err);
      end
      begin
        repeat (3) @(posedge clk);
        #2;
        rst_n = 1'b1;
      end
    join
    check(d == 32'h565A_0001 && !err, "access started in reset completes after it");
    apb_xfer(1'b0, RegRetryLimit, '0, d, err);
    check(d == 32'h2 && !err, "access in the first cycles after reset");
    rd_check(qreg(10, QCtrl), 32'h0, "queue disabled by reset");
    rd_check(qreg(10, QDrTail), 32'h0, "ring pointer cleared by reset");
    rd_check(RegRetryLimit, 32'h2, "RETRY_LIMIT after reset");
    rd(RegStatus, d);
    check(d == 32'h2, "job table empty after reset, clear running");
    spad_clear_done = 1'b1;
    rd_check(RegModBase + 16'hC, 32'h0000_101F, "modulus VALID cleared by reset");
    for (int m = 0; m < 4; m++) write_modulus(m, 32'h7FFF_0001 + 32'(2 * m), 31, 16, 1'b1);
    queue_setup(10, 3, 3);
    for (int n = 0; n < 3; n++) begin
      std_job(w, 32'h7100 + 32'(n), 12, 2, 6, 1'b0);
      put_desc(10, w, exp_ok(w[0], 0));
    end
    doorbell(10);
    wait_done(100000, "after reset");
    wait_idle("after reset");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    apb_req           = '0;
    mod_rd_req        = '0;
    seed_ded          = '0;
    spad_clear_done   = 1'b0;
    desc_ready_pct    = 100;
    cpl_ready_pct     = 100;
    unit_ready_pct    = 100;
    retry_limit_model = 2;
    cycle             = 0;
    n_pass            = 0;
    n_fail            = 0;
    registers_done    = 1'b0;
    modtab_done       = 1'b0;
    for (int q = 0; q < NumQueues; q++) begin
      cpl_fail_left[q] = 0;
      dr_size[q]       = 1;
      cr_size[q]       = 1;
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #2;
    rst_n = 1'b1;

    // no fetch before the scratchpad clear
    queue_setup(15, 2, 2);
    begin
      dwords_t w;
      std_job(w, 32'h0F00, 12, 1, 4, 1'b0);
      put_desc(15, w, exp_status(w[0], 0, StatusInvalid, 8'd8));
      doorbell(15);
    end
    repeat (200) @(posedge clk);
    check(desc_fetch_count.size() == 0, "no descriptor fetch before CLEAR_DONE");
    spad_clear_done = 1'b1;
    wait_done(50000, "first job");

    if (selected("registers")) test_registers();
    if (selected("modtab")) test_modtab();
    if (selected("validation")) test_validation();
    if (selected("wait_prev")) test_wait_prev();
    if (selected("full_table")) test_full_table();
    if (selected("cpl_ring")) test_cpl_ring();
    if (selected("irq_cycles")) test_irq_cycles();
    if (selected("reservation")) test_reservation();
    if (selected("cpl_errors")) test_cpl_errors();
    if (selected("desc_errors")) test_desc_errors();
    if (selected("aborts")) test_aborts();
    if (selected("starve")) test_starve();
    if (selected("store_tail")) test_store_tail();
    if (selected("random")) test_random();
    if (selected("reset")) test_reset();
    end_tests();

    repeat (20) @(posedge clk);
    $display(
      "attempt starts %0d, retries %0d, faults %0d, WAIT_PREV starts %0d, steps %0d, completion writes %0d",
      starts, retries_seen, faults_seen, wait_prev_starts, dispatched, cpl_writes);
    // the mix is a figure of the whole suite, which no single test reaches
    if (whole_suite()) begin
      check(retries_seen > 10 && wait_prev_starts > 10 && dispatched > 500, "traffic mix exercised");
    end
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_vz_cmd failed");
    $finish;
  end

endmodule
