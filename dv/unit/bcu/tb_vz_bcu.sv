// =============================================================================
// tb_vz_bcu.sv : unit testbench of the basis conversion unit
// =============================================================================

module tb_vz_bcu;
  import vz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam string UnitName = "bcu";
  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned CaseTimeout = 400_000;
  localparam int unsigned PoisonBank = 0;
  localparam int unsigned MaxCaseWords = 64 * 4096;
  localparam int unsigned NumCfg = 7;
  localparam real MinProductRate = 0.9 * 64.0;

`include "vz_unit_bench.svh"

  // ===========================================================================
  // Device under test
  // ===========================================================================

  const_req_t                 const_req;
  logic                       const_req_ready;
  const_beat_t                const_beat;
  logic         [        7:0] ecc_corr;

  vz_bcu #(
    .Cfg(VzSimCfg)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .step_cmd_i       (step_cmd),
    .step_valid_i     (step_valid),
    .step_ready_o     (step_ready),
    .unit_prog_o      (unit_prog),
    .prog_query_o     (prog_query),
    .prog_count_i     (prog_count),
    .mod_rd_req_o     (mod_req),
    .mod_rd_rsp_i     (mod_rsp),
    .abort_mask_i     (abort_mask),
    .busy_o           (busy),
    .err_event_o      (err_event),
    .const_req_o      (const_req),
    .const_req_ready_i(const_req_ready),
    .const_beat_i     (const_beat),
    .ecc_corr_o       (ecc_corr),
    .spad_rd_req_o    (rd_req),
    .spad_rd_gnt_i    (rd_gnt),
    .spad_rd_rsp_i    (rd_rsp),
    .spad_wr_req_o    (wr_req),
    .spad_wr_gnt_i    (wr_gnt)
  );

  // ===========================================================================
  // Reference data
  // ===========================================================================

  logic [31:0] case_cfg  [      NumCfg];
  logic [31:0] case_in   [MaxCaseWords];
  logic [31:0] case_const[  ConstWords];
  logic [31:0] case_exp  [MaxCaseWords];
  logic [31:0] case_tmp  [MaxCaseWords];

  // case parameters
  int unsigned cf_op;
  int unsigned cf_log_n;
  int unsigned cf_sources;
  int unsigned cf_limbs;
  int unsigned cf_first;
  int unsigned cf_src;
  int unsigned cf_words;

  task automatic load_case(input string name);
    for (int unsigned i = 0; i < MaxCaseWords; i++) begin
      case_in[i]  = 'x;
      case_exp[i] = 'x;
      case_tmp[i] = 'x;
    end
    for (int unsigned i = 0; i < ConstWords; i++) begin
      case_const[i] = 'x;
    end
    $readmemh({vec_dir, "/", name, "_cfg.hex"}, case_cfg);
    $readmemh({vec_dir, "/", name, "_in.hex"}, case_in);
    $readmemh({vec_dir, "/", name, "_const.hex"}, case_const);
    $readmemh({vec_dir, "/", name, "_exp.hex"}, case_exp);
    if (case_cfg[0] == 0) begin
      $readmemh({vec_dir, "/", name, "_tmp.hex"}, case_tmp);
    end
    cf_op      = case_cfg[0];
    cf_log_n   = case_cfg[1];
    cf_sources = case_cfg[2];
    cf_limbs   = case_cfg[3];
    cf_first   = case_cfg[4];
    cf_src     = case_cfg[5];
    cf_words   = case_cfg[6];
  endtask

  function automatic int unsigned in_limbs();
    return (cf_op == 2) ? cf_limbs : cf_sources;
  endfunction

  function automatic int unsigned out_limbs();
    return (cf_op == 2) ? cf_limbs - 1 : cf_limbs;
  endfunction

  // ===========================================================================
  // Request shapes and ECC counter
  // ===========================================================================

  int unsigned conflict_errors;
  int unsigned ecc_corr_count;

  always @(posedge clk) begin
    if (rst_n) begin
      ecc_corr_count <= ecc_corr_count + int'(ecc_corr);

      // every request of the unit covers 64 distinct banks
      if (rd_req.valid && ($countones(rd_req.en) != 64)) begin
        conflict_errors <= conflict_errors + 1;
        $display("[%0d] read request with %0d banks", cycle, $countones(rd_req.en));
      end
      if (wr_req.valid && ($countones(wr_req.en) != 64)) begin
        conflict_errors <= conflict_errors + 1;
        $display("[%0d] write request with %0d banks", cycle, $countones(wr_req.en));
      end
    end
  end

  // ===========================================================================
  // Constant context stand-in
  // ===========================================================================

  // Blocks live in a word memory by byte address. An accepted request is
  // answered after a random latency with its beats in a random order, at
  // most one per cycle with random gaps, then one done pulse. A request of
  // an aborted job is answered with nothing.
  logic            [31:0] cmem                [longint unsigned];
  int unsigned            const_ready_pct;
  logic                   const_ready_q;
  bit                     const_fast;
  const_req_t             creq_q;
  bit                     cbusy_q;
  int unsigned            cwait_q;
  int unsigned            corder_q            [256];
  int unsigned            cnext_q;
  int unsigned            cbeats_q;
  int unsigned            const_reqs;
  longint unsigned        const_done_cycle;

  assign const_req_ready = rst_n && !cbusy_q && const_ready_q;

  function automatic logic [AxiDataW-1:0] const_beat_data(input const_req_t req,
                                                          input int unsigned beat);
    logic [AxiDataW-1:0] data;
    longint unsigned base;
    base = longint'(req.addr) / 4 + longint'(beat) * BeatWords;
    for (int unsigned w = 0; w < BeatWords; w++) begin
      data[w*32+:32] = cmem.exists(base + w) ? cmem[base+w] : 32'h0;
    end
    return data;
  endfunction

  always @(posedge clk) begin
    const_beat    <= '0;
    const_ready_q <= ($urandom_range(99) < const_ready_pct);
    if (!rst_n) begin
      cbusy_q <= 1'b0;
    end else if (const_req.valid && const_req_ready) begin
      cbusy_q    <= 1'b1;
      creq_q     <= const_req;
      cwait_q    <= const_fast ? 1 : $urandom_range(40, 5);
      cbeats_q   <= int'(const_req.bursts) * BurstBeats;
      cnext_q    <= 0;
      const_reqs <= const_reqs + 1;
      for (int unsigned i = 0; i < 256; i++) corder_q[i] = i;
    end else if (cbusy_q) begin
      if (abort_mask[creq_q.job]) begin
        cbusy_q <= 1'b0;
      end else if (cwait_q != 0) begin
        cwait_q <= cwait_q - 1;
        // shuffle the beat order while waiting
        for (int unsigned i = 0; i < 8; i++) begin
          automatic int unsigned a = $urandom_range(cbeats_q - 1);
          automatic int unsigned b = $urandom_range(cbeats_q - 1);
          automatic int unsigned t = corder_q[a];
          corder_q[a] = corder_q[b];
          corder_q[b] = t;
        end
      end else if (cnext_q < cbeats_q) begin
        if (const_fast || ($urandom_range(99) < 70)) begin
          const_beat.valid   <= 1'b1;
          const_beat.job     <= creq_q.job;
          const_beat.attempt <= creq_q.attempt;
          const_beat.beat    <= ConstBeatW'(corder_q[cnext_q]);
          const_beat.data    <= const_beat_data(creq_q, corder_q[cnext_q]);
          cnext_q            <= cnext_q + 1;
        end
      end else begin
        const_beat.done    <= 1'b1;
        const_beat.job     <= creq_q.job;
        const_beat.attempt <= creq_q.attempt;
        const_done_cycle   <= cycle;
        cbusy_q            <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  // one step of the current case; slots follow the case's limb counts
  typedef struct {
    int unsigned job;
    int unsigned attempt;
    int unsigned step;
    int unsigned page;
    int unsigned slot_in;
    int unsigned slot_out;
    int unsigned slot_tmp;
    longint unsigned addr;
  } run_t;

  task automatic send_step(input run_t run);
    bcu_rec_t  rec;
    step_cmd_t cmd;
    rec                     = '0;
    rec.common.opcode       = (cf_op == 0) ? OpBcuExt : ((cf_op == 1) ? OpBcuLinComb : OpBcuRescale);
    rec.common.has_producer = 1'b0;
    rec.common.limb_count   = LimbW'(cf_limbs);
    rec.common.first_mod    = ModIdxW'(cf_first);
    rec.slot_in             = SlotW'(run.slot_in);
    rec.slot_out            = SlotW'(run.slot_out);
    rec.slot_tmp            = (cf_op == 0) ? SlotW'(run.slot_tmp) : '0;
    rec.src_count           = (cf_op == 2) ? '0 : SrcCountW'(cf_sources);
    rec.src_mod             = (cf_op == 0) ? ModIdxW'(cf_src) : '0;
    rec.const_addr_lo       = run.addr[31:0];
    rec.const_addr_hi       = run.addr[47:32];
    cmd                     = '0;
    cmd.job                 = JobW'(run.job);
    cmd.attempt             = AttemptW'(run.attempt);
    cmd.step                = StepW'(run.step);
    cmd.queue               = QueueW'(run.job % NumQueues);
    cmd.log_n               = LogNW'(cf_log_n);
    cmd.region_base         = PageW'(run.page);
    cmd.region_slots        = SlotW'(255);
    cmd.rec                 = rec_words_t'(rec);
    issue_step(cmd);
  endtask

  // the case's source limbs into the run's slots, its block into memory
  task automatic put_case(input run_t run);
    for (int unsigned l = 0; l < in_limbs(); l++) begin
      for (int unsigned w = 0; w < (1 << cf_log_n); w++) begin
        spad[phys_index(run.page, slot_addr(run.slot_in + l, cf_log_n, w))] =
            case_in[(l<<cf_log_n)+w];
      end
    end
    for (int unsigned l = 0; l < out_limbs(); l++) begin
      for (int unsigned w = 0; w < (1 << cf_log_n); w++) begin
        spad[phys_index(run.page, slot_addr(run.slot_out + l, cf_log_n, w))] = 32'hdead_beef;
      end
    end
    for (int unsigned i = 0; i < ConstWords; i++) begin
      cmem[run.addr/4+i] = (i < cf_words) ? case_const[i] : 32'h0;
    end
  endtask

  function automatic int unsigned diff_limb(input bit tmp, input run_t run, input int unsigned l);
    int unsigned bad;
    logic [31:0] want;
    logic [31:0] got;
    bad = 0;
    for (int unsigned w = 0; w < (1 << cf_log_n); w++) begin
      want = tmp ? case_tmp[(l<<cf_log_n)+w] : case_exp[(l<<cf_log_n)+w];
      got  = spad[phys_index(run.page, slot_addr((tmp ? run.slot_tmp : run.slot_out) + l,
                                                 cf_log_n, w))];
      if (got !== want) begin
        if (bad < 4) begin
          $display("  %s limb %0d word %0d: got %h want %h", tmp ? "scaled" : "result", l, w, got,
                   want);
        end
        bad++;
      end
    end
    return bad;
  endfunction

  // waits for the step's limbs; each limb is compared as it is reported
  task automatic wait_results(input run_t run, output bit ok, output int unsigned bad);
    int unsigned t;
    int unsigned seen;
    t    = 0;
    seen = 0;
    bad  = 0;
    while ((seen < out_limbs()) && (t < CaseTimeout)) begin
      @(posedge clk);
      #0.1;
      while (seen < limbs_done[run.job][run.step]) begin
        bad += diff_limb(0, run, seen);
        seen++;
      end
      t++;
    end
    ok = (limbs_done[run.job][run.step] == out_limbs());
  endtask

  function automatic run_t make_run(input int unsigned job, input int unsigned page);
    run_t run;
    run.job      = job;
    run.attempt  = 1;
    run.step     = 0;
    run.page     = page;
    run.slot_in  = 0;
    run.slot_tmp = in_limbs();
    run.slot_out = (cf_op == 0) ? 2 * in_limbs() : in_limbs();
    run.addr     = 48'h10_0000_0000 + longint'(job) * 48'h1_0000;
    return run;
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================

  // one case from its vectors, every result limb checked as it is reported
  task automatic run_case(input string name, input int unsigned job, input int unsigned page);
    run_t        run;
    bit          ok;
    bit          idle;
    int unsigned bad;
    int unsigned bad_tmp;
    load_case(name);
    clear_job(job);
    run = make_run(job, page);
    put_case(run);
    send_step(run);
    wait_results(run, ok, bad);
    wait_idle(job, idle);
    bad_tmp = 0;
    if (cf_op == 0) begin
      for (int unsigned l = 0; l < cf_sources; l++) begin
        bad_tmp += diff_limb(1, run, l);
      end
    end
    check(ok && idle && (starts[job][0] == 1) && (bad == 0) && (bad_tmp == 0), $sformatf(
          "%s: %0d result limbs at 2^%0d match the reference", name, out_limbs(), cf_log_n));
  endtask

  // products per cycle from the first read to the last limb, no refusals
  task automatic case_throughput(input string name, input int unsigned job,
                                 input int unsigned page);
    run_t            run;
    bit              ok;
    int unsigned     bad;
    longint unsigned grants_before;
    real             rate;
    real             steady;
    longint unsigned span;
    load_case(name);
    clear_job(job);
    run = make_run(job, page);
    put_case(run);
    rd_refuse_pct    = 0;
    wr_refuse_pct    = 0;
    const_fast       = 1'b1;
    const_ready_pct  = 100;
    grants_before    = rd_grants;
    first_read_cycle = 0;
    send_step(run);
    wait_results(run, ok, bad);
    span   = last_limb_cycle - first_read_cycle;
    rate   = 64.0 * real'(rd_grants - grants_before) / real'(span);
    steady = 64.0 * real'(rd_grants - grants_before) / real'(last_read_cycle - first_read_cycle + 1);
    $display("%s: %0d reads, %0d cycles first read to last limb, %0.2f products per cycle",
             name, rd_grants - grants_before, span, rate);
    $display("%s: %0.2f products per cycle from the first read to the last read", name, steady);
    check(ok && (bad == 0), $sformatf("%s: results match without refusals", name));
    check(rate >= MinProductRate, $sformatf(
          "%s: at least 90%% of 64 products per cycle (%0.2f)", name, rate));
    rd_refuse_pct   = 20;
    wr_refuse_pct   = 20;
    const_fast      = 1'b0;
    const_ready_pct = 60;
  endtask

  // three different steps queued back to back, then checked
  task automatic case_mix();
    string       names[3] = '{"lc", "ext_12_1", "rs12"};
    run_t        runs [3];
    bit          ok;
    bit          all_ok;
    int unsigned bad;
    all_ok = 1'b1;
    for (int unsigned i = 0; i < 3; i++) begin
      load_case(names[i]);
      clear_job(20 + i);
      runs[i] = make_run(20 + i, 64 + 48 * i);
      put_case(runs[i]);
    end
    for (int unsigned i = 0; i < 3; i++) begin
      load_case(names[i]);
      send_step(runs[i]);
    end
    bad = 0;
    for (int unsigned i = 0; i < 3; i++) begin
      load_case(names[i]);
      wait_results(runs[i], ok, bad);
      all_ok &= ok && (bad == 0);
    end
    check(all_ok, "lincomb, extension and rescale queued back to back all match");
  endtask

  // more steps than the queue holds, sent back to back
  int unsigned step_held;

  always @(posedge clk) begin
    if (rst_n && step_valid && !step_ready) step_held++;
  end

  task automatic case_queue_full();
    run_t        runs [5];
    bit          ok;
    bit          all_ok;
    int unsigned bad;
    int unsigned held;
    all_ok = 1'b1;
    load_case("lc");
    for (int unsigned i = 0; i < 5; i++) begin
      clear_job(25 + i);
      runs[i] = make_run(25 + i, 16 * i);
      put_case(runs[i]);
    end
    held = step_held;
    for (int unsigned i = 0; i < 5; i++) send_step(runs[i]);
    bad = 0;
    for (int unsigned i = 0; i < 5; i++) begin
      wait_results(runs[i], ok, bad);
      all_ok &= ok && (bad == 0);
    end
    check(step_held > held, "a step held while the queue is full");
    check(all_ok, "five lincomb steps sent back to back all match");
  endtask

  // single error in a constant corrected and counted, double error reported
  task automatic case_const_ecc();
    run_t        run;
    bit          ok;
    int unsigned bad;
    int unsigned corr_before;
    int unsigned errs_before;
    int unsigned t;

    // single error in word 3 of the block, read by result limb 0
    load_case("lc");
    clear_job(9);
    run = make_run(9, 0);
    put_case(run);
    corr_before = ecc_corr_count;
    send_step(run);
    t = 0;
    while (!(const_beat.done && (const_beat.job == JobW'(9))) && (t < CaseTimeout)) begin
      @(posedge clk);
      t++;
    end
    @(negedge clk);
    dut.u_ctrl.u_const.gen_bank[3].u_ram.mem[0] ^= 39'h10_0000;
    wait_results(run, ok, bad);
    check(ok && (bad == 0), "constant single error: results still match");
    check(ecc_corr_count == corr_before + 1, "constant single error corrected and counted once");

    // double error in word S+1 of the block, the first constant of limb 1
    clear_job(10);
    run = make_run(10, 0);
    put_case(run);
    injected_errors += 1;
    errs_before = err_count;
    send_step(run);
    t = 0;
    while (!(const_beat.done && (const_beat.job == JobW'(10))) && (t < CaseTimeout)) begin
      @(posedge clk);
      t++;
    end
    @(negedge clk);
    // "lc" has five sources, so word 6 is bank 6 of row 0
    dut.u_ctrl.u_const.gen_bank[6].u_ram.mem[0] ^= 39'h0_0000_0003;
    settle_abort(10, ok);
    check(
        ok && (err_count == errs_before + 1) && (last_err.cause == CauseConstDed) &&
          (last_err.job == JobW'(10)) && (last_err.limb == LimbW'(1)) &&
          (last_err.detail[11:0] == 12'(cf_sources + 1)),
        "constant double error reported as CONST_DED on result limb 1 with its word");
    check(limbs_done[10][0] <= 1, "constant double error: limb 1 not reported finished");
    clear_job(10);
    run.attempt = 2;
    send_step(run);
    wait_results(run, ok, bad);
    check(ok && (bad == 0), "constant double error: the next attempt completes");
  endtask

  // Words the lane forces changed while the lane took them. The accumulator
  // is checked against the residue accumulated beside it (its value is
  // hi * 2^32 + lo). The quotient and remainder registers carry no residue,
  // so the bits they would hold are followed from the values they load. The
  // last cycle, whose release comes before the taking edge, is left out.
  task automatic hold_lane_force(input int unsigned which, input int unsigned cycles,
                                 output longint unsigned injected);
    logic [1:0]  real_bits;
    bit          known;
    bit          taken;
    logic [63:0] stuck;
    injected = 0;
    known    = 1'b0;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      unique case (which)
        0: begin
          stuck    = 64'(dut.gen_lane[5].u_mac.acc_lo_q);
          stuck[3] = 1'b1;
          stuck[4] = 1'b0;
          taken    = dut.red_en[0] ||
                     (dut.gen_lane[5].u_mac.acc_en_i && !dut.gen_lane[5].u_mac.first_i);
          if (taken && (c + 1 < cycles) &&
              (((64'(dut.gen_lane[5].u_mac.acc_hi_q) % 127) * 16 + stuck % 127) % 127 !=
               64'(dut.gen_lane[5].u_mac.acc_res_q))) begin
            injected++;
          end
        end
        1: begin
          if (known && dut.red_en[8] && (real_bits != 2'b01) && (c + 1 < cycles)) injected++;
          if (dut.red_en[7]) begin
            real_bits = 2'(dut.gen_lane[37].u_reduce.quot_sum >> 3);
            known     = 1'b1;
          end
        end
        default: begin
          if (known && dut.gen_lane[60].u_mac.u_modmul.valid_q[5] && (real_bits != 2'b01) &&
              (c + 1 < cycles)) begin
            injected++;
          end
          if (dut.gen_lane[60].u_mac.u_modmul.valid_q[4]) begin
            real_bits = dut.gen_lane[60].u_mac.u_modmul.r_sel[3:2];
            known     = 1'b1;
          end
        end
      endcase
      @(posedge clk);
    end
  endtask

  // stuck bits in a lane: accumulator, reduction and scaling multiplier
  task automatic case_fault(input int unsigned which);
    run_t            run;
    bit              ok;
    bit              seen;
    int unsigned     bad;
    int unsigned     errs_before;
    int unsigned     t;
    string           what;
    longint unsigned injected;
    load_case(which == 2 ? "ext_12_12" : "lc");
    clear_job(11 + which);
    run = make_run(11 + which, 0);
    put_case(run);
    injected_errors += 1;
    errs_before = err_count;
    send_step(run);
    seen = 0;
    t    = 0;
    while (!seen && (t < CaseTimeout)) begin
      @(posedge clk);
      seen = (which == 2) ? dut.valid_d[vz_bcu_pkg::MulAt] && dut.beat_d[vz_bcu_pkg::MulAt].scale :
          dut.sum_d[vz_bcu_pkg::SumAt];
      t++;
    end
    unique case (which)
      0: begin
        what = "accumulator";
        force dut.gen_lane[5].u_mac.acc_lo_q[3] = 1'b1;
        force dut.gen_lane[5].u_mac.acc_lo_q[4] = 1'b0;
      end
      1: begin
        what = "reduction quotient";
        force dut.gen_lane[37].u_reduce.s8_t[1] = 1'b1;
        force dut.gen_lane[37].u_reduce.s8_t[2] = 1'b0;
      end
      default: begin
        what = "scaling multiplier";
        force dut.gen_lane[60].u_mac.u_modmul.s6_r[2] = 1'b1;
        force dut.gen_lane[60].u_mac.u_modmul.s6_r[3] = 1'b0;
      end
    endcase
    hold_lane_force(which, 40, injected);
    unique case (which)
      0: begin
        release dut.gen_lane[5].u_mac.acc_lo_q[3];
        release dut.gen_lane[5].u_mac.acc_lo_q[4];
      end
      1: begin
        release dut.gen_lane[37].u_reduce.s8_t[1];
        release dut.gen_lane[37].u_reduce.s8_t[2];
      end
      default: begin
        release dut.gen_lane[60].u_mac.u_modmul.s6_r[2];
        release dut.gen_lane[60].u_mac.u_modmul.s6_r[3];
      end
    endcase
    check_injected(injected, $sformatf("%s fault", what));
    settle_abort(11 + which, ok);
    check(
        seen && ok && (err_count == errs_before + 1) && (last_err.job == JobW'(11 + which)) &&
          (last_err.cause == CauseResidue) && (limbs_done[11+which][0] == 0),
        $sformatf("%s fault in a lane reported as RESIDUE, no limb finished", what));
    clear_job(11 + which);
    run.attempt = 2;
    send_step(run);
    wait_results(run, ok, bad);
    check(ok && (bad == 0), $sformatf("%s fault: the next attempt completes", what));
  endtask

  // abort in mid-step: reads and writes stop, busy falls, nothing is reported
  task automatic case_abort();
    run_t            run;
    bit              ok;
    int unsigned     bad;
    longint unsigned abort_cycle;
    int unsigned     limbs_at_abort;
    load_case("ext_12_12");
    clear_job(14);
    run = make_run(14, 0);
    put_case(run);
    send_step(run);
    repeat (3000) @(posedge clk);
    @(negedge clk);
    abort_mask[14] = 1'b1;
    abort_cycle    = cycle;
    limbs_at_abort = limbs_done[14][0];
    wait_idle(14, ok);
    check(
        ok && (last_read_cycle <= abort_cycle + longint'(AbortBound)) &&
          (last_write_cycle <= abort_cycle + longint'(AbortBound)) &&
          (cycle <= abort_cycle + longint'(AbortBound)),
        $sformatf(
        "abort: last read %0d, last write %0d, idle %0d cycles after the abort",
        longint'(last_read_cycle) - longint'(abort_cycle),
        longint'(last_write_cycle) - longint'(abort_cycle),
        longint'(cycle) - longint'(abort_cycle)
        ));
    check((limbs_done[14][0] == limbs_at_abort) && (limbs_at_abort > 0) &&
          (limbs_at_abort < out_limbs()), "abort: no limb reported after the abort");
    repeat (4) @(posedge clk);
    abort_mask[14] = 1'b0;
    clear_job(14);
    run.attempt = 2;
    send_step(run);
    wait_results(run, ok, bad);
    check(ok && (bad == 0), "abort: the job runs again afterwards");
  endtask

  // writes mostly refused: result reads follow scaled chunks still queued
  task automatic case_backpressure();
    run_t        run;
    bit          ok;
    int unsigned bad;
    int unsigned bad_tmp;
    load_case("ext_12_1");
    clear_job(23);
    run = make_run(23, 0);
    put_case(run);
    rd_refuse_pct = 10;
    wr_refuse_pct = 85;
    send_step(run);
    wait_results(run, ok, bad);
    bad_tmp = 0;
    for (int unsigned l = 0; l < cf_sources; l++) begin
      bad_tmp += diff_limb(1, run, l);
    end
    check(ok && (bad == 0) && (bad_tmp == 0), "ext_12_1 under 85% write refusal matches");
    rd_refuse_pct = 20;
    wr_refuse_pct = 20;
  endtask

  // abort while the constant request is presented and not yet taken
  task automatic case_abort_fetch();
    run_t        run;
    bit          ok;
    bit          held;
    int unsigned bad;
    load_case("lc");
    clear_job(24);
    run = make_run(24, 0);
    put_case(run);
    const_ready_pct = 0;
    send_step(run);
    repeat (20) @(posedge clk);
    @(negedge clk);
    abort_mask[24] = 1'b1;
    repeat (100) @(posedge clk);
    held = const_req.valid && (const_req.job == JobW'(24)) && busy[24];
    const_ready_pct = 60;
    wait_idle(24, ok);
    check(held && ok && !const_req.valid && (starts[24][0] == 0) && (limbs_done[24][0] == 0),
          "abort during the fetch: request held until taken, then the job leaves unstarted");
    repeat (4) @(posedge clk);
    abort_mask[24] = 1'b0;
    clear_job(24);
    run.attempt = 2;
    send_step(run);
    wait_results(run, ok, bad);
    check(ok && (bad == 0), "abort during the fetch: the next attempt completes");
  endtask

  // scratchpad double error and modulus table double error
  task automatic case_ded();
    run_t        run;
    bit          ok;
    int unsigned errs_before;
    longint unsigned ded_before;
    load_case("ext_12_1");
    clear_job(15);
    run = make_run(15, 0);
    put_case(run);
    injected_errors += 2;
    errs_before = err_count;
    send_step(run);
    repeat (300) @(posedge clk);
    poison_next = 1'b1;
    settle_abort(15, ok);
    check_injected(longint'(!poison_next), "poisoned read");
    poison_next = 1'b0;
    check(
        ok && (err_count == errs_before + 1) && (last_err.cause == CauseSpadDed) &&
          (limbs_done[15][0] == 0),
        "poisoned read reported as SPAD_DED");
    clear_job(16);
    run = make_run(16, 0);
    put_case(run);
    ded_before = mod_ded_lookups;
    mod_ded_inject[cf_first] = 1'b1;
    send_step(run);
    settle_abort(16, ok);
    mod_ded_inject[cf_first] = 1'b0;
    check_injected(mod_ded_lookups - ded_before, "modulus double error");
    check(
        ok && (err_count == errs_before + 2) && (last_err.cause == CauseModDed) &&
          (last_err.detail[5:0] == ModIdxW'(cf_first)) && (limbs_done[16][0] == 0),
        "modulus double error reported as MOD_DED with the index");
  endtask

  // DETAIL of a read error: check 1 in bits 63:56, term in bits 21:16 and
  // 64-word chunk in bits 9:0
  function automatic logic [63:0] read_detail(input int unsigned term, input int unsigned chunk);
    return (64'd1 << 56) | (64'(term) << 16) | 64'(chunk);
  endfunction

  // poison the read of one chunk of one slot, which stays presented until granted
  task automatic poison_chunk(input run_t run, input int unsigned slot, input int unsigned chunk,
                              output bit seen);
    logic [RelAddrW-1:0] rel;
    logic [SpadRowW-1:0] row;
    logic [   BankW-1:0] bank;
    int unsigned         t;
    rel  = RelAddrW'(slot_addr(slot, cf_log_n, chunk * 64));
    row  = vz_spad_row(PageW'(run.page), rel);
    bank = vz_skew_bank(rel);
    seen = 1'b0;
    t    = 0;
    while (!seen && (t < CaseTimeout)) begin
      @(negedge clk);
      seen = rd_req.valid && rd_req.en[bank] && (rd_req.row[bank] == row);
      t++;
    end
    poison_next = seen;
  endtask

  // term and limb of a poisoned read in both passes of BCU_EXT
  // poison one chunk of a read and check the SPAD_DED record of its job
  task automatic ded_read(input int unsigned job, input bit scaled, input int unsigned source,
                          input int unsigned limb, input int unsigned chunk, input string what);
    run_t        run;
    bit          seen;
    bit          ok;
    int unsigned errs_before;
    clear_job(job);
    run = make_run(job, 0);
    put_case(run);
    injected_errors += 1;
    errs_before = err_count;
    send_step(run);
    poison_chunk(run, (scaled ? run.slot_tmp : run.slot_in) + source, chunk, seen);
    settle_abort(job, ok);
    check(
        seen && ok && (err_count == errs_before + 1) && (last_err.cause == CauseSpadDed) &&
          (last_err.job == JobW'(job)) && (last_err.step == '0) && (last_err.limb == LimbW'(limb)) &&
          (last_err.detail == read_detail(source, chunk)),
        $sformatf("%s %0d chunk %0d: SPAD_DED on limb %0d, detail %h", what, source, chunk, limb,
                  last_err.detail));
  endtask

  task automatic case_ded_term();
    load_case("ext_12_1");

    // source limb 3 in the scaling pass
    ded_read(30, 1'b0, 3, 3, 19, "scaling read of source");

    // scaled limb 5 read by result limb 0
    ded_read(31, 1'b1, 5, 0, 19, "result read of scaled limb");
  endtask

  // reset in mid-run, then a step in the first cycle after reset
  task automatic case_reset();
    run_t        run;
    bit          ok;
    int unsigned bad;
    load_case("ext_1_12");
    clear_job(17);
    run = make_run(17, 0);
    put_case(run);
    send_step(run);
    repeat (400) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    check(
        (busy == '0) && !step_ready && !rd_req.valid && !wr_req.valid && !err_event.valid &&
          !const_req.valid && !unit_prog.start.valid && !unit_prog.limb.valid,
        "outputs idle in reset");
    @(negedge clk);
    rst_n = 1'b1;
    clear_job(17);
    run.attempt = 2;
    send_step(run);
    wait_results(run, ok, bad);
    check(ok && (bad == 0) && (starts[17][0] == 1),
          "step taken in the first cycle after reset completes");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    load_vectors(1'b1);

    conflict_errors = 0;
    step_held       = 0;
    ecc_corr_count  = 0;
    const_reqs      = 0;
    const_ready_pct = 60;
    const_fast      = 1'b0;
    start_bench();

    if (selected("ext_1_1")) run_case("ext_1_1", 1, 0);
    if (selected("ext_1_12")) run_case("ext_1_12", 1, 0);
    if (selected("ext_1_36")) run_case("ext_1_36", 1, 0);
    if (selected("ext_12_1")) run_case("ext_12_1", 2, 0);
    if (selected("ext_12_12")) run_case("ext_12_12", 2, 32);
    if (selected("ext_12_36")) run_case("ext_12_36", 2, 0);
    if (selected("ext_24_1")) run_case("ext_24_1", 3, 16);
    if (selected("ext_24_12")) run_case("ext_24_12", 3, 0);
    if (selected("ext_24_36")) run_case("ext_24_36", 3, 0);
    if (selected("ext16")) run_case("ext16", 4, 0);
    if (selected("rs12q")) run_case("rs12q", 5, 8);
    if (selected("rs16q")) run_case("rs16q", 5, 0);
    if (selected("rs12")) run_case("rs12", 6, 3);
    if (selected("lc")) run_case("lc", 7, 5);
    if (selected("lcmax")) run_case("lcmax", 7, 0);
    if (selected("lcsmall")) run_case("lcsmall", 8, 1);
    if (selected("mix")) case_mix();
    if (selected("queue_full")) case_queue_full();
    if (selected("throughput_tp")) case_throughput("tp", 18, 0);
    if (selected("throughput_ext_1_36")) case_throughput("ext_1_36", 19, 0);
    if (selected("const_ecc")) case_const_ecc();
    if (selected("fault_0")) case_fault(0);
    if (selected("fault_1")) case_fault(1);
    if (selected("fault_2")) case_fault(2);
    if (selected("abort")) case_abort();
    if (selected("backpressure")) case_backpressure();
    if (selected("abort_fetch")) case_abort_fetch();
    if (selected("ded")) case_ded();
    if (selected("ded_term")) case_ded_term();
    if (selected("reset")) case_reset();
    end_tests();

    check(conflict_errors == 0, "every request covers 64 distinct banks");
    check(err_count == injected_errors, "only the injected faults raised errors");
    finish_bench();
  end

endmodule
