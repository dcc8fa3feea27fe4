// =============================================================================
// tb_vz_vmu.sv : unit testbench of the modular vector unit
// =============================================================================

module tb_vz_vmu;
  import vz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam string UnitName = "vmu";
  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned CaseTimeout = 100_000;
  localparam int unsigned PoisonBank = 77;
  localparam int unsigned MaxImage = 4 * 65536 + 256;
  localparam int unsigned MaxExpect = 2 * 65536;
  localparam int unsigned HdrWords = 7;
  localparam int unsigned RowWords = 128;
  localparam int unsigned BurstRows = 2;
  localparam logic [31:0] Garbage = 32'hdead_beef;

  // operations of the case header
  localparam int unsigned CaseAdd = 0;
  localparam int unsigned CaseSub = 1;
  localparam int unsigned CaseMul = 2;
  localparam int unsigned CaseMulC = 3;
  localparam int unsigned CaseMac = 4;
  localparam int unsigned CaseMacKey = 5;
  localparam int unsigned CaseChain = 6;

`include "vz_unit_bench.svh"

  // ===========================================================================
  // Device under test
  // ===========================================================================

  key_req_t                   key_req;
  logic                       key_req_ready;
  key_stat_t                  key_stat;
  key_rel_t                   key_rel;
  const_req_t                 const_req;
  logic                       const_req_ready;
  const_beat_t                const_beat;

  vz_vmu #(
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
    .key_req_o        (key_req),
    .key_req_ready_i  (key_req_ready),
    .key_stat_i       (key_stat),
    .key_rel_o        (key_rel),
    .const_req_o      (const_req),
    .const_req_ready_i(const_req_ready),
    .const_beat_i     (const_beat),
    .spad_rd_req_o    (rd_req),
    .spad_rd_gnt_i    (rd_gnt),
    .spad_rd_rsp_i    (rd_rsp),
    .spad_wr_req_o    (wr_req),
    .spad_wr_gnt_i    (wr_gnt)
  );

  // ===========================================================================
  // Reference data
  // ===========================================================================

  class vcase;
    string              name;
    int unsigned        op;
    int unsigned        log_n;
    int unsigned        limbs;
    int unsigned        terms;
    int unsigned        first;
    logic        [31:0] img     [];
    logic        [31:0] expect_w[];

    function int unsigned n();
      return 1 << log_n;
    endfunction

    function bit uses_b();
      return op inside {CaseAdd, CaseSub, CaseMul, CaseMac, CaseChain};
    endfunction

    function int unsigned a_off(int unsigned d, int unsigned i);
      return (d * limbs + i) * n();
    endfunction

    function int unsigned b_off(int unsigned d, int unsigned i);
      return (terms * limbs + d * limbs + i) * n();
    endfunction

    function int unsigned key_off(int unsigned burst);
      return terms * limbs * n() + burst * 2 * RowWords;
    endfunction

    function int unsigned const_off();
      return (uses_b() ? 2 : 1) * terms * limbs * n();
    endfunction

    function int unsigned bursts();
      return limbs * terms * (n() / RowWords);
    endfunction
  endclass

  // one step of a case placed in a region
  class vrun;
    vcase        c;
    int unsigned op;
    int unsigned job;
    int unsigned attempt;
    int unsigned step;
    int unsigned page;
    int unsigned slot_a;
    int unsigned slot_b;
    int unsigned slot_out;
    int unsigned slot_out2;
    int unsigned key_slot;
    int unsigned key_slots;
    bit          has_producer;
    bit          sync_whole;
    int unsigned producer;
    int unsigned region_slots;
  endclass

  logic [31:0] hdr_buf[ HdrWords];
  logic [31:0] img_buf[ MaxImage];
  logic [31:0] exp_buf[MaxExpect];

  function automatic vcase load_case(input string name);
    vcase c;
    c = new;
    for (int unsigned i = 0; i < HdrWords; i++) hdr_buf[i] = 'x;
    $readmemh({vec_dir, "/", name, "_hdr.hex"}, hdr_buf);
    $readmemh({vec_dir, "/", name, "_in.hex"}, img_buf);
    $readmemh({vec_dir, "/", name, "_exp.hex"}, exp_buf);
    if ($isunknown(hdr_buf[6])) $fatal(1, "case %s missing in %s", name, vec_dir);
    c.name     = name;
    c.op       = hdr_buf[0];
    c.log_n    = hdr_buf[1];
    c.limbs    = hdr_buf[2];
    c.terms    = hdr_buf[3];
    c.first    = hdr_buf[4];
    c.img      = new[hdr_buf[5]];
    c.expect_w = new[hdr_buf[6]];
    foreach (c.img[i]) c.img[i] = img_buf[i];
    foreach (c.expect_w[i]) c.expect_w[i] = exp_buf[i];
    return c;
  endfunction

  // ===========================================================================
  // Request shapes, written words and progress times
  // ===========================================================================

  int unsigned     conflict_errors;
  longint unsigned wr_words;
  int unsigned     half_writes;
  longint unsigned start_cycle;
  longint unsigned start_at       [NumJobs];
  longint unsigned limb_cycle     [NumJobs] [16] [64];

  always @(posedge clk) begin
    if (wr_gnt) begin
      wr_words <= wr_words + $countones(wr_req.en);
      if ($countones(wr_req.en) == NumBanks / 2) half_writes <= half_writes + 1;
    end
    if (rst_n) begin
      if (unit_prog.start.valid) begin
        start_cycle <= cycle;
        start_at[unit_prog.start.job] <= cycle;
      end
      if (unit_prog.limb.valid) begin
        limb_cycle[unit_prog.limb.job][unit_prog.limb.step][
          limbs_done[unit_prog.limb.job][unit_prog.limb.step]] <= cycle;
      end

      // a read covers a whole row, a write a row or one half of the banks
      if (rd_req.valid && ($countones(rd_req.en) != NumBanks)) begin
        conflict_errors <= conflict_errors + 1;
        $display("[%0d] read request with %0d banks", cycle, $countones(rd_req.en));
      end
      if (wr_req.valid && !($countones(wr_req.en) inside {NumBanks, NumBanks / 2})) begin
        conflict_errors <= conflict_errors + 1;
        $display("[%0d] write request with %0d banks", cycle, $countones(wr_req.en));
      end
    end
  end

  // ===========================================================================
  // Key context stand-in
  // ===========================================================================

  // Lands one burst every key_interval cycles while the ring has room,
  // straight into the scratchpad array, and counts key limb i checked
  // key_check_delay cycles after its last burst landed. The stream closes
  // as soon as every burst is released. Counts of another attempt show up
  // for one cycle in every stream.
  vrun             key_runs         [int];
  vrun             key_run;
  bit              key_open;
  key_req_t        key_cur;
  int unsigned     key_total;
  int unsigned     key_ring;
  int unsigned     key_next;
  int unsigned     key_landed;
  int unsigned     key_checked;
  int unsigned     key_timer;
  int unsigned     key_interval;
  int unsigned     key_check_delay;
  longint unsigned key_limb_landed  [64];
  longint unsigned key_checked_cycle[64];
  longint unsigned key_first_land;
  longint unsigned key_last_release;
  int unsigned     key_released_q;
  int unsigned     key_errors;
  int unsigned     key_streams;
  bit              key_stray;

  assign key_req_ready = rst_n && !key_open;

  always @(posedge clk) begin
    int unsigned per_limb;
    int unsigned rel;
    if (!rst_n) begin
      key_open       <= 1'b0;
      key_stat       <= '0;
      key_released_q <= 0;
    end else begin
      rel = int'(key_rel.released);
      if (key_open && (rel < key_released_q)) begin
        key_errors++;
        $display("[%0d] key release went back from %0d to %0d", cycle, key_released_q, rel);
      end
      if (key_open && ((rel > key_landed) || (rel > key_total))) begin
        key_errors++;
        $display("[%0d] key release %0d beyond landed %0d", cycle, rel, key_landed);
      end
      if (key_open && (rel != key_released_q)) key_last_release <= cycle;
      key_released_q <= rel;

      if (key_req.valid && key_req_ready) begin
        key_run = key_runs[int'(key_req.job)];
        key_cur  <= key_req;
        key_open <= 1'b1;
        key_total = int'(key_req.limbs) * int'(key_req.digits) * ((1 << key_req.log_n) / RowWords);
        key_ring = int'(key_req.ring_slots) * (1 << key_req.log_n) / 256;
        key_next = 0;
        key_landed = 0;
        key_checked = 0;
        key_stray = 1'b0;
        key_timer = key_interval;
        key_released_q <= 0;
        key_first_land <= 0;
        key_streams++;
        if ((key_run == null) || (key_run.attempt != int'(key_req.attempt)) ||
            (key_run.step != int'(key_req.step)) || (key_total != key_run.c.bursts())) begin
          key_errors++;
          $display("[%0d] key request for an unknown step", cycle);
        end
      end else if (key_open) begin
        per_limb = key_total / int'(key_cur.limbs);
        if (abort_mask[key_cur.job]) begin
          key_open <= 1'b0;
        end else begin
          if (key_timer > 1) key_timer--;
          else if ((key_next < key_total) && (key_next < rel + key_ring)) begin
            for (int unsigned w = 0; w < 2 * RowWords; w++) begin
              spad[phys_index(
                  key_cur.region_base,
                  key_cur.ring_slot*(1<<key_cur.log_n)+256*(key_next%key_ring)+w
              )] <= key_run.c.img[key_run.c.key_off(
                  key_next
              )+w];
            end
            if (key_next == 0) key_first_land <= cycle;
            key_next++;
            key_landed = key_next;
            if (key_next % per_limb == 0) key_limb_landed[key_next/per_limb-1] = cycle;
            key_timer = key_interval;
          end
          if ((key_checked < int'(key_cur.limbs)) && (key_landed >= (key_checked + 1) * per_limb) &&
              (cycle >= key_limb_landed[key_checked] + key_check_delay)) begin
            key_checked_cycle[key_checked] = cycle;
            key_checked++;
          end
          // the stream closes when every burst is released, checked or not
          if (rel == key_total) begin
            key_open <= 1'b0;
          end
        end
      end
      key_stat.valid   <= key_open && !(key_req.valid && key_req_ready);
      key_stat.job     <= key_cur.job;
      key_stat.attempt <= key_cur.attempt;
      key_stat.landed  <= KeyPtrW'(key_landed);
      key_stat.checked <= LimbW'(key_checked);
      // counts of another attempt, for one cycle after the third burst landed
      if (key_open && (key_landed == 3) && !key_stray) begin
        key_stat.attempt <= key_cur.attempt + 1'b1;
        key_stat.landed  <= KeyPtrW'(key_total);
        key_stat.checked <= key_cur.limbs;
        key_stray = 1'b1;
      end
      if (key_req.valid && key_req_ready) key_stat.valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Constant context stand-in
  // ===========================================================================

  // Beats come in a random order with random gaps, then the done pulse.
  // One garbage beat with a done pulse of another attempt comes in between.
  vrun         const_runs   [int];
  vrun         const_run;
  bit          const_busy;
  const_req_t  const_cur;
  int unsigned const_order  [16];
  int unsigned const_index;
  bit          const_stray;
  int unsigned const_delay;
  int unsigned const_errors;

  assign const_req_ready = rst_n && !const_busy;

  always @(posedge clk) begin
    const_beat.valid <= 1'b0;
    const_beat.done  <= 1'b0;
    if (!rst_n) begin
      const_busy <= 1'b0;
    end else if (const_req.valid && const_req_ready) begin
      const_run = const_runs[int'(const_req.job)];
      const_cur  <= const_req;
      const_busy <= 1'b1;
      const_index = 0;
      const_stray = 1'b0;
      const_delay = $urandom_range(30, 5);
      for (int unsigned i = 0; i < 16; i++) const_order[i] = i;
      for (int unsigned i = 15; i > 0; i--) begin
        int unsigned pick;
        int unsigned held;
        pick              = $urandom_range(i);
        held              = const_order[i];
        const_order[i]    = const_order[pick];
        const_order[pick] = held;
      end
      if ((const_run == null) || (const_req.bursts != 1) ||
          (const_req.mod_index != ModIdxW'(const_run.c.first))) begin
        const_errors++;
        $display("[%0d] constant request for an unknown step", cycle);
      end
    end else if (const_busy) begin
      if (abort_mask[const_cur.job]) begin
        const_busy <= 1'b0;
      end else if (const_delay != 0) begin
        const_delay--;
      end else if (const_index < 16) begin
        // a garbage beat and a done of another attempt come in between
        if ((const_index == 5) && !const_stray) begin
          const_beat.valid   <= 1'b1;
          const_beat.done    <= 1'b1;
          const_beat.job     <= const_cur.job;
          const_beat.attempt <= const_cur.attempt + 1'b1;
          const_beat.beat    <= ConstBeatW'(const_order[0]);
          const_beat.data    <= {AxiDataW / 32{Garbage}};
          const_stray = 1'b1;
        end else if ($urandom_range(99) < 70) begin
          const_beat.valid   <= 1'b1;
          const_beat.job     <= const_cur.job;
          const_beat.attempt <= const_cur.attempt;
          const_beat.beat    <= ConstBeatW'(const_order[const_index]);
          for (int unsigned w = 0; w < BeatWords; w++) begin
            const_beat.data[w*32+:32] <=
                const_run.c.img[const_run.c.const_off() + 16 * const_order[const_index] + w];
          end
          const_index++;
        end
      end else begin
        const_beat.done    <= 1'b1;
        const_beat.job     <= const_cur.job;
        const_beat.attempt <= const_cur.attempt;
        const_busy         <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  // slots: A terms, B terms, OUT, OUT2, key ring
  function automatic vrun place(input vcase c, input int unsigned job, input int unsigned page,
                                input int unsigned key_slots);
    vrun r;
    int unsigned next;
    r              = new;
    r.c            = c;
    r.op           = (c.op == CaseChain) ? CaseAdd : c.op;
    r.job          = job;
    r.attempt      = 1;
    r.step         = 0;
    r.page         = page;
    r.slot_a       = 0;
    next           = c.terms * c.limbs;
    r.slot_b       = c.uses_b() ? next : 0;
    next           = c.uses_b() ? 2 * next : next;
    r.slot_out     = next;
    r.slot_out2    = (c.op inside {CaseMacKey, CaseChain}) ? next + c.limbs : 0;
    next           = (c.op inside {CaseMacKey, CaseChain}) ? next + 2 * c.limbs : next + c.limbs;
    r.key_slot     = (c.op == CaseMacKey) ? next : 0;
    r.key_slots    = (c.op == CaseMacKey) ? key_slots : 0;
    r.region_slots = next + r.key_slots;
    return r;
  endfunction

  task automatic put_limb(input vrun r, input int unsigned slot, input int unsigned off);
    for (int unsigned w = 0; w < r.c.n(); w++) begin
      spad[phys_index(r.page, slot*r.c.n()+w)] = r.c.img[off+w];
    end
  endtask

  task automatic fill_limb(input vrun r, input int unsigned slot);
    for (int unsigned w = 0; w < r.c.n(); w++) begin
      spad[phys_index(r.page, slot*r.c.n()+w)] = Garbage;
    end
  endtask

  // operands in, results and key ring overwritten
  task automatic put_case(input vrun r);
    vcase c;
    c = r.c;
    for (int unsigned d = 0; d < c.terms; d++) begin
      for (int unsigned i = 0; i < c.limbs; i++) begin
        put_limb(r, r.slot_a + d * c.limbs + i, c.a_off(d, i));
        if (c.uses_b()) put_limb(r, r.slot_b + d * c.limbs + i, c.b_off(d, i));
      end
    end
    for (int unsigned i = 0; i < c.limbs; i++) begin
      if (r.slot_out != r.slot_a) fill_limb(r, r.slot_out + i);
      if (c.op inside {CaseMacKey, CaseChain}) fill_limb(r, r.slot_out2 + i);
    end
    for (int unsigned s = 0; s < r.key_slots; s++) fill_limb(r, r.key_slot + s);
  endtask

  function automatic int unsigned diff_limbs(input vrun r, input int unsigned slot,
                                             input int unsigned exp_limb);
    int unsigned bad;
    logic [31:0] got;
    logic [31:0] want;
    bad = 0;
    for (int unsigned i = 0; i < r.c.limbs; i++) begin
      for (int unsigned w = 0; w < r.c.n(); w++) begin
        got  = spad[phys_index(r.page, (slot+i)*r.c.n()+w)];
        want = r.c.expect_w[(exp_limb+i)*r.c.n()+w];
        if (got !== want) begin
          if (bad < 4) begin
            $display("  %s limb %0d word %0d: got %h want %h", r.c.name, i, w, got, want);
          end
          bad++;
        end
      end
    end
    return bad;
  endfunction

  function automatic int unsigned reads_of(input vrun r);
    int unsigned phases;
    phases = (r.op == CaseMulC) ? 1 : (r.op == CaseMacKey) ? 3 : 2;
    return r.c.limbs * r.c.terms * (r.c.n() / RowWords) * phases;
  endfunction

  // OUT, and OUT2 of a key or chain case
  function automatic int unsigned diff_case(input vrun r);
    int unsigned bad;
    bad = diff_limbs(r, r.slot_out, 0);
    if (r.c.op inside {CaseMacKey, CaseChain}) bad += diff_limbs(r, r.slot_out2, r.c.limbs);
    return bad;
  endfunction

  task automatic send_step(input vrun r);
    vmu_rec_t  rec;
    step_cmd_t cmd;
    rec                     = '0;
    rec.common.opcode       = 8'(OpVmuAdd) + 8'(r.op);
    rec.common.producer     = StepW'(r.producer);
    rec.common.has_producer = r.has_producer;
    rec.common.sync_whole   = r.sync_whole;
    rec.common.limb_count   = LimbW'(r.c.limbs);
    rec.common.first_mod    = ModIdxW'(r.c.first);
    rec.slot_a              = SlotW'(r.slot_a);
    rec.slot_b              = SlotW'(r.slot_b);
    rec.slot_out            = SlotW'(r.slot_out);
    rec.slot_out2           = SlotW'(r.slot_out2);
    rec.terms               = (r.op inside {CaseMac, CaseMacKey}) ? TermW'(r.c.terms) : '0;
    rec.src_addr_lo         = 32'h0010_0000 * r.job;
    rec.key_slot            = SlotW'(r.key_slot);
    rec.key_slots           = SlotW'(r.key_slots);
    cmd                     = '0;
    cmd.job                 = JobW'(r.job);
    cmd.attempt             = AttemptW'(r.attempt);
    cmd.step                = StepW'(r.step);
    cmd.queue               = QueueW'(r.job % NumQueues);
    cmd.log_n               = LogNW'(r.c.log_n);
    cmd.region_base         = PageW'(r.page);
    cmd.region_slots        = SlotW'(r.region_slots);
    cmd.rec                 = rec_words_t'(rec);
    if (r.op == CaseMacKey) key_runs[r.job] = r;
    if (r.op == CaseMulC) const_runs[r.job] = r;
    issue_step(cmd);
  endtask

  // one step, alone, checked against the reference
  task automatic run_case(input string name, input int unsigned job, input int unsigned page,
                          input int unsigned key_slots);
    vcase c;
    vrun  r;
    bit   ok;
    bit   idle;
    c = load_case(name);
    r = place(c, job, page, key_slots);
    clear_job(job);
    put_case(r);
    send_step(r);
    wait_limbs(job, 0, c.limbs, ok);
    wait_idle(job, idle);
    check(ok && idle && (starts[job][0] == 1) && (diff_case(r) == 0), $sformatf(
          "%s matches the reference", name));
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================

  // every form at 2^12 and 2^13 with random grant refusals
  task automatic case_forms();
    run_case("add12", 1, 0, 0);
    run_case("sub12", 2, 16, 0);
    run_case("mul12", 3, 32, 0);
    run_case("mulc12", 4, 48, 0);
    run_case("mac12", 5, 64, 0);
    run_case("key12", 6, 96, 1);
    run_case("mulc13", 7, 128, 0);
    run_case("mac13", 8, 160, 0);
    run_case("key13", 9, 192, 2);
  endtask

  // the result range equals the first operand range
  task automatic case_in_place();
    vcase c;
    vrun  r;
    bit   ok;
    c = load_case("add12");
    r = place(c, 10, 0, 0);
    r.slot_out = r.slot_a;
    clear_job(10);
    put_case(r);
    send_step(r);
    wait_limbs(10, 0, c.limbs, ok);
    check(ok && (diff_case(r) == 0), "in-place add matches the reference");
  endtask

  // VMU_MULC limb by limb behind a VMU_ADD of the same job
  task automatic case_chain();
    vcase c;
    vrun  r0;
    vrun  r1;
    bit   ok;
    c               = load_case("chain12");
    r0              = place(c, 11, 0, 0);
    r1              = place(c, 11, 0, 0);
    r1.op           = CaseMulC;
    r1.step         = 1;
    r1.slot_a       = r0.slot_out;
    r1.slot_out     = r0.slot_out2;
    r1.has_producer = 1'b1;
    r1.producer     = 0;
    clear_job(11);
    put_case(r0);
    send_step(r0);
    send_step(r1);
    wait_limbs(11, 1, c.limbs, ok);
    check(ok && (starts[11][0] == 1) && (starts[11][1] == 1) && (diff_case(r0) == 0),
          "add then multiply by constant, chained limb by limb");
    check(
        (limb_cycle[11][1][0] > limb_cycle[11][0][0]) &&
          (limb_cycle[11][1][2] > limb_cycle[11][0][2]),
        "each chained limb after its producer");
  endtask

  // limbs finish only after their key limb passed its checks
  task automatic case_key_checks();
    vcase c;
    vrun  r;
    bit   ok;
    bit   order;
    c = load_case("key14");
    r = place(c, 12, 0, 2);
    clear_job(12);
    put_case(r);
    key_check_delay = 400;
    send_step(r);
    wait_limbs(12, 0, c.limbs, ok);
    order = 1'b1;
    for (int unsigned i = 0; i < c.limbs; i++) begin
      order &= (limb_cycle[12][0][i] > key_checked_cycle[i]);
      $display("  key limb %0d checked at %0d, reported at %0d", i, key_checked_cycle[i],
               limb_cycle[12][0][i]);
    end
    check(ok && (diff_case(r) == 0), "2^14 key inner product with slow key checks matches");
    check(order, "a key step's limbs are reported after their key checks");
    key_check_delay = 30;
  endtask

  // independent steps of every form queued back to back, two key streams
  task automatic case_mix();
    string names[8] = '{"key12", "keyb12", "mulc12", "add12", "mac12", "mulc13", "key13", "sub12"};
    int unsigned slots[8] = '{1, 1, 0, 0, 0, 0, 2, 0};
    vrun runs[8];
    int unsigned bad;
    bit ok;
    bit all_ok;
    bit order;
    for (int unsigned i = 0; i < 8; i++) begin
      runs[i] = place(load_case(names[i]), 13 + i, 16 + 28 * i, slots[i]);
      clear_job(13 + i);
      put_case(runs[i]);
    end
    for (int unsigned i = 0; i < 8; i++) begin
      send_step(runs[i]);
    end
    all_ok = 1'b1;
    bad    = 0;
    for (int unsigned i = 0; i < 8; i++) begin
      wait_limbs(13 + i, 0, runs[i].c.limbs, ok);
      bad += diff_case(runs[i]);
      all_ok &= ok;
    end
    check(all_ok && (bad == 0), "eight steps of every form queued back to back all match");
    // every read of a step comes before the first read of the next one
    order = 1'b1;
    for (int unsigned i = 1; i < 8; i++) begin
      order &= (start_at[13+i] >= start_at[12+i] + longint'(reads_of(runs[i-1])));
    end
    check(order, "each queued step starts at its first read, after the previous step's reads");
  endtask

  // words per cycle without backpressure, every form at 2^16
  task automatic measure(input string name, input int unsigned job, input int unsigned interval,
                         input real words_per_read, input real floor_rate, input string unit_name);
    vcase            c;
    vrun             r;
    bit              ok;
    longint unsigned reads_before;
    longint unsigned span;
    longint unsigned total;
    real             steady;
    real             overall;
    c = load_case(name);
    r = place(c, job, 0, 1);
    clear_job(job);
    put_case(r);
    key_interval = interval;
    repeat (40) @(posedge clk);
    first_read_cycle = 0;
    reads_before     = rd_grants;
    send_step(r);
    wait_limbs(job, 0, c.limbs, ok);
    span    = last_read_cycle - first_read_cycle + 1;
    total   = last_limb_cycle - start_cycle;
    steady  = words_per_read * real'(rd_grants - reads_before) / real'(span);
    overall = words_per_read * real'(rd_grants - reads_before) / real'(total);
    $display("%-8s %0d reads in %0d cycles: %0.2f %s per cycle, %0.2f from start to last limb",
             name, rd_grants - reads_before, span, steady, unit_name, overall);
    check(ok && (diff_case(r) == 0), $sformatf("%s without backpressure matches", name));
    check(steady >= floor_rate, $sformatf(
          "%s at %0.2f %s per cycle, floor %0.2f", name, steady, unit_name, floor_rate));
    key_interval = 4;
  endtask

  task automatic case_throughput();
    int unsigned halves_before;
    rd_refuse_pct = 0;
    wr_refuse_pct = 0;
    measure("tmulc16", 21, 4, 128.0, 0.97 * 128.0, "words");
    measure("tadd16", 22, 4, 64.0, 0.97 * 64.0, "words");
    measure("tsub16", 23, 4, 64.0, 0.97 * 64.0, "words");
    halves_before = half_writes;
    measure("tmul16", 24, 4, 64.0, 0.97 * 64.0, "words");
    check(half_writes > halves_before, "two-operand results written in half rows");
    measure("tmac16", 25, 4, 64.0, 0.97 * 64.0, "products");
    measure("tkey16", 26, 4, 1.0 / 3.0, 0.97 / 4.0, "key bursts");
    measure("tkey16", 27, 1, 1.0 / 3.0, 0.97 / 3.0, "key bursts");
    rd_refuse_pct = 20;
    wr_refuse_pct = 20;
  endtask

  // stuck bits on one lane's adder output, then the retry completes
  task automatic case_fault_add();
    vcase c;
    vrun r;
    bit ok;
    int unsigned errs_before;
    int unsigned t;
    longint unsigned injected;
    c = load_case("add12");
    r = place(c, 28, 0, 0);
    clear_job(28);
    put_case(r);
    injected_errors += 1;
    errs_before = err_count;
    send_step(r);
    t = 0;
    while ((limbs_done[28][0] == 0) && (t < CaseTimeout)) begin
      @(posedge clk);
      t++;
    end
    force dut.gen_lane[37].u_lane.pre_a_q.value[3] = 1'b1;
    force dut.gen_lane[37].u_lane.pre_a_q.value[4] = 1'b0;
    // lane words taken with the forced bits changed, the release cycle left out
    injected = 0;
    for (int unsigned cy = 0; cy < 40; cy++) begin
      @(negedge clk);
      if ((cy + 1 < 40) && dut.gen_lane[37].u_lane.pre_valid_q &&
          stuck_changes(dut.gen_lane[37].u_lane.pre_a_q.value,
                        dut.gen_lane[37].u_lane.pre_a_q.res, 3)) begin
        injected++;
      end
      @(posedge clk);
    end
    release dut.gen_lane[37].u_lane.pre_a_q.value[3];
    release dut.gen_lane[37].u_lane.pre_a_q.value[4];
    check_injected(injected, "lane adder fault");
    settle_abort(28, ok);
    check(
        ok && (err_count == errs_before + 1) && (last_err.job == JobW'(28)) &&
          (last_err.cause == CauseResidue) && (last_err.detail[63:56] == 8'd2) &&
          (limbs_done[28][0] < c.limbs),
        "lane adder fault reported as RESIDUE, limbs held");
    clear_job(28);
    r.attempt = 2;
    put_case(r);
    send_step(r);
    wait_limbs(28, 0, c.limbs, ok);
    check(ok && (diff_case(r) == 0), "lane adder fault cleared by the retry");
  endtask

  // stuck bit on one lane's accumulator sum during a multiply-accumulate
  task automatic case_fault_acc();
    vcase c;
    vrun r;
    bit ok;
    int unsigned errs_before;
    longint unsigned injected;
    c = load_case("mac12");
    r = place(c, 29, 0, 0);
    clear_job(29);
    put_case(r);
    injected_errors += 1;
    errs_before = err_count;
    send_step(r);
    repeat (120) @(posedge clk);
    force dut.gen_lane[90].u_lane.acc_sum.value[5] = 1'b1;
    force dut.gen_lane[90].u_lane.acc_sum.value[6] = 1'b0;
    // sums taken with the forced bits changed, the release cycle left out
    injected = 0;
    for (int unsigned cy = 0; cy < 30; cy++) begin
      @(negedge clk);
      if ((cy + 1 < 30) && dut.gen_lane[90].u_lane.mul_valid &&
          stuck_changes(dut.gen_lane[90].u_lane.acc_sum.value,
                        dut.gen_lane[90].u_lane.acc_sum.res, 5)) begin
        injected++;
      end
      @(posedge clk);
    end
    release dut.gen_lane[90].u_lane.acc_sum.value[5];
    release dut.gen_lane[90].u_lane.acc_sum.value[6];
    check_injected(injected, "lane accumulator fault");
    settle_abort(29, ok);
    check(
        ok && (err_count == errs_before + 1) && (last_err.job == JobW'(29)) &&
          (last_err.cause == CauseResidue) && (limbs_done[29][0] < c.limbs),
        "lane accumulator fault reported as RESIDUE");
  endtask

  // scratchpad double error and modulus table double error
  task automatic case_ded();
    vcase c;
    vrun r;
    bit ok;
    int unsigned errs_before;
    longint unsigned ded_before;
    c = load_case("mul12");
    r = place(c, 30, 0, 0);
    clear_job(30);
    put_case(r);
    injected_errors += 2;
    errs_before = err_count;
    send_step(r);
    repeat (60) @(posedge clk);
    poison_next = 1'b1;
    settle_abort(30, ok);
    check_injected(longint'(!poison_next), "poisoned read");
    poison_next = 1'b0;
    check(
        ok && (err_count == errs_before + 1) && (last_err.cause == CauseSpadDed) &&
          (last_err.job == JobW'(30)),
        "poisoned read reported as SPAD_DED");
    r.job = 31;
    clear_job(31);
    ded_before = mod_ded_lookups;
    mod_ded_inject[1] = 1'b1;
    send_step(r);
    settle_abort(31, ok);
    mod_ded_inject[1] = 1'b0;
    check_injected(mod_ded_lookups - ded_before, "modulus double error");
    check(
        ok && (err_count == errs_before + 2) && (last_err.cause == CauseModDed) &&
          (last_err.limb == LimbW'(1)) && (limbs_done[31][0] <= 1),
        "modulus double error reported as MOD_DED for its limb");
  endtask

  // abort in mid-step: reads and writes stop, busy falls, nothing is reported
  task automatic case_abort(input string name, input int unsigned job, input int unsigned after);
    vcase c;
    vrun r;
    bit ok;
    longint unsigned abort_cycle;
    int unsigned limbs_at_abort;
    c = load_case(name);
    r = place(c, job, 0, 1);
    clear_job(job);
    put_case(r);
    send_step(r);
    repeat (after) @(posedge clk);
    @(negedge clk);
    abort_mask[job] = 1'b1;
    abort_cycle    = cycle;
    limbs_at_abort = limbs_done[job][0];
    wait_idle(job, ok);
    check(
        ok && (last_read_cycle <= abort_cycle + longint'(AbortBound)) &&
          (last_write_cycle <= abort_cycle + longint'(AbortBound)) &&
          (cycle <= abort_cycle + 200),
        $sformatf(
        "%s abort: last read %0d, last write %0d, idle %0d cycles after the abort",
        name,
        longint'(last_read_cycle) - longint'(abort_cycle),
        longint'(last_write_cycle) - longint'(abort_cycle),
        longint'(cycle) - longint'(abort_cycle)
        ));
    check(limbs_done[job][0] == limbs_at_abort, $sformatf(
          "%s abort: no limb reported after the abort", name));
    repeat (4) @(posedge clk);
    abort_mask[job] = 1'b0;
    clear_job(job);
    r.attempt = 2;
    put_case(r);
    send_step(r);
    wait_limbs(job, 0, c.limbs, ok);
    check(ok && (diff_case(r) == 0), $sformatf("%s runs again after the abort", name));
  endtask

  // reset with a key stream open, then a step right after reset
  task automatic case_reset();
    vcase c;
    vrun  r;
    bit   ok;
    c = load_case("key12");
    r = place(c, 3, 0, 1);
    clear_job(3);
    put_case(r);
    send_step(r);
    repeat (150) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    check(
        (busy == '0) && !step_ready && !rd_req.valid && !wr_req.valid && !err_event.valid &&
          !key_req.valid && !const_req.valid && (key_rel.released == '0) &&
          !unit_prog.start.valid && !unit_prog.limb.valid,
        "outputs idle in reset");
    @(negedge clk);
    rst_n = 1'b1;
    clear_job(3);
    r.attempt = 2;
    put_case(r);
    send_step(r);
    wait_limbs(3, 0, c.limbs, ok);
    check(ok && (starts[3][0] == 1) && (diff_case(r) == 0),
          "key step taken in the first cycle after reset completes");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    load_vectors(1'b1);

    wr_words        = 0;
    half_writes     = 0;
    conflict_errors = 0;
    start_cycle     = 0;
    key_interval    = 4;
    key_check_delay = 30;
    key_errors      = 0;
    key_streams     = 0;
    const_errors    = 0;
    start_bench();

    if (selected("forms")) case_forms();
    if (selected("in_place")) case_in_place();
    if (selected("chain")) case_chain();
    if (selected("key_checks")) case_key_checks();
    if (selected("mix")) case_mix();
    if (selected("throughput")) case_throughput();
    if (selected("fault_add")) case_fault_add();
    if (selected("fault_acc")) case_fault_acc();
    if (selected("ded")) case_ded();
    if (selected("abort_mul14")) case_abort("mul14", 1, 150);
    if (selected("abort_key14")) case_abort("key14", 2, 300);
    if (selected("reset")) case_reset();
    end_tests();

    check(err_count == injected_errors, "only the injected faults raised errors");
    check((conflict_errors == 0) && (key_errors == 0) && (const_errors == 0),
          "requests, key releases and constant requests well formed");
    finish_bench();
  end

endmodule
