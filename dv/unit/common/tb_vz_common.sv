// =============================================================================
// tb_vz_common.sv : unit tests of the common library modules
// =============================================================================

module tb_vz_common;
  import vz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  // verilog_format: off
  localparam longint unsigned Seed           = 64'hc0de_5eed_1234_abcd;
  localparam int unsigned     EccWords       = 300;
  localparam int unsigned     FifoCycles     = 20000;
  localparam int unsigned     AguLoads       = 3000;
  localparam int unsigned     WatchdogCycles = 200000;
  localparam realtime         ResetDelay     = 0.1ns;

  localparam int unsigned     NumFifos       = 3;
  localparam int unsigned     FifoDepths [NumFifos] = '{1, 3, 4};
  localparam int unsigned     FifoDataW      = 32;

  localparam int unsigned     StepCycles     = 20000;
  localparam int unsigned     NumStepQueues  = 2;
  localparam int unsigned     StepDepths [NumStepQueues] = '{2, 4};
  localparam int unsigned     StepDataW      = 27;
  // most steps belong to a few jobs, so that aborts hit queued steps
  localparam int unsigned     StepHotJobs    = 4;

  localparam int unsigned     RamCycles      = 6000;
  localparam int unsigned     NumRams        = 6;
  // the first four are 1R1W, the rest single-port
  localparam int unsigned     NumRams1r1w    = 4;
  localparam int unsigned     RamDepths [NumRams] = '{48,  64, 512, 300, 1000, 100};
  localparam int unsigned     RamWidths [NumRams] = '{130, 97, 64,  39,  39,   256};

  localparam int unsigned     BaseW          = 48;
  localparam int unsigned     IndexW         = 32;
  localparam int unsigned     Shift          = 10;
  // verilog_format: on

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;
  longint unsigned rng;
  int unsigned     passed;
  int unsigned     failed;

  `include "vz_unit_select.svh"

  initial clk = 1'b0;
  always #1.389 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    close_test(1);
    $display("watchdog expired after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL at cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // xorshift64
  function automatic longint unsigned rand64();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng;
  endfunction

  function automatic longint unsigned rand_below(longint unsigned limit);
    return rand64() % limit;
  endfunction

  // ===========================================================================
  // SECDED
  // ===========================================================================

  logic [WordW-1:0] ecc_data;
  logic [CodeW-1:0] ecc_code;
  logic [CodeW-1:0] ecc_rx;
  logic [WordW-1:0] ecc_fixed;
  logic             ecc_single;
  logic             ecc_double;

  vz_secded_enc u_enc (
    .data_i(ecc_data),
    .code_o(ecc_code)
  );

  vz_secded_dec u_dec (
    .code_i  (ecc_rx),
    .data_o  (ecc_fixed),
    .single_o(ecc_single),
    .double_o(ecc_double)
  );

  task automatic ecc_word(logic [WordW-1:0] word);
    logic [CodeW-1:0] code;
    ecc_data = word;
    #0.1;
    code = ecc_code;
    check(code[WordW-1:0] == word, "code carries the data bits");

    ecc_rx = code;
    #0.1;
    check(ecc_fixed == word && !ecc_single && !ecc_double, $sformatf("clean word %08h", word));

    for (int unsigned i = 0; i < CodeW; i++) begin
      ecc_rx = code ^ (CodeW'(1) << i);
      #0.1;
      check(ecc_fixed == word && ecc_single && !ecc_double, $sformatf(
            "word %08h, single error at bit %0d", word, i));
    end

    for (int unsigned i = 0; i < CodeW; i++) begin
      for (int unsigned j = i + 1; j < CodeW; j++) begin
        ecc_rx = code ^ (CodeW'(1) << i) ^ (CodeW'(1) << j);
        #0.1;
        check(!ecc_single && ecc_double, $sformatf(
              "word %08h, double error at bits %0d and %0d", word, i, j));
      end
    end
  endtask

  task automatic test_secded();
    ecc_data = '0;
    #0.1;
    check(ecc_code == '0, "all-zero word encodes to all-zero code");
    ecc_word('0);
    ecc_word('1);
    for (int unsigned n = 0; n < EccWords; n++) begin
      ecc_word(WordW'(rand64()));
    end
  endtask

  // ===========================================================================
  // FIFO, three depths against a queue model
  // ===========================================================================

  bit          fifo_run;
  int unsigned fifo_push_pct;
  int unsigned fifo_pop_pct;
  int unsigned fifo_full_seen [NumFifos];
  int unsigned fifo_flushes [NumFifos];

  for (genvar f = 0; f < NumFifos; f++) begin : gen_fifo
    localparam int unsigned Depth = FifoDepths[f];
    localparam int unsigned CountW = $clog2(Depth + 1);

    logic                 flush;
    logic                 in_valid;
    logic                 in_ready;
    logic [FifoDataW-1:0] in_data;
    logic                 out_valid;
    logic                 out_ready;
    logic [FifoDataW-1:0] out_data;
    logic [CountW-1:0]    count;
    logic [FifoDataW-1:0] model [$];

    vz_fifo #(
      .Depth (Depth),
      .data_t(logic [FifoDataW-1:0])
    ) u_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
    );

    initial begin
      flush     = 1'b0;
      in_valid  = 1'b0;
      in_data   = '0;
      out_ready = 1'b0;
    end

    bit after_reset;

    // Outputs depend on flops only, so the handshake of the coming edge is
    // known here and the model is advanced before the edge. Reset changes at
    // ResetDelay after the falling edge, so this runs after it.
    always @(negedge clk) begin
      bit push;
      bit pop;
      #(ResetDelay * 2);
      if (cycle == 0) begin
        // before the first edge
      end else if (!rst_n) begin
        model.delete();
        after_reset = 1'b1;
        check(!out_valid && !in_ready && count == '0, $sformatf(
              "fifo %0d: idle while in reset", Depth));
      end else if (fifo_run) begin
        check(out_valid == (model.size() != 0), $sformatf("fifo %0d: out_valid", Depth));
        check(in_ready == (model.size() < Depth && !after_reset), $sformatf(
              "fifo %0d: in_ready", Depth));
        after_reset = 1'b0;
        check(int'(count) == model.size(), $sformatf("fifo %0d: count", Depth));
        if (out_valid && model.size() != 0) begin
          check(out_data == model[0], $sformatf(
                "fifo %0d: data %08h, expected %08h", Depth, out_data, model[0]));
        end
        if (model.size() == Depth) fifo_full_seen[f]++;

        // next inputs
        flush     = (rand_below(64) == 0);
        in_valid  = (rand_below(100) < 64'(fifo_push_pct));
        in_data   = FifoDataW'(rand64());
        out_ready = (rand_below(100) < 64'(fifo_pop_pct));

        push = in_valid && in_ready;
        pop  = out_valid && out_ready;
        if (flush) begin
          model.delete();
          fifo_flushes[f]++;
        end else begin
          if (pop) void'(model.pop_front());
          if (push) model.push_back(in_data);
        end
      end else begin
        after_reset = 1'b0;
        flush       = 1'b0;
        in_valid    = 1'b0;
        out_ready   = 1'b0;
      end
    end
  end

  task automatic test_fifo();
    int unsigned pct[3][2] = '{'{50, 50}, '{90, 30}, '{30, 90}};
    for (int unsigned phase = 0; phase < 3; phase++) begin
      fifo_push_pct = pct[phase][0];
      fifo_pop_pct  = pct[phase][1];
      fifo_run      = 1'b1;
      repeat (FifoCycles / 3) @(negedge clk);
    end

    // reset in mid-traffic, then traffic from the first cycle after it
    fifo_push_pct = 70;
    fifo_pop_pct  = 50;
    @(negedge clk);
    #ResetDelay rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #ResetDelay rst_n = 1'b1;
    repeat (FifoCycles / 10) @(negedge clk);
    fifo_run = 1'b0;
    @(negedge clk);

    for (int unsigned f = 0; f < NumFifos; f++) begin
      check(fifo_full_seen[f] != 0 && fifo_flushes[f] != 0, $sformatf(
            "fifo %0d reached full and saw a flush", FifoDepths[f]));
    end
  endtask

  // ===========================================================================
  // Step queue, two depths against a queue model
  // ===========================================================================

  typedef struct packed {
    logic [JobW-1:0]      job;
    logic [StepDataW-1:0] data;
  } sq_step_t;

  typedef struct {
    sq_step_t step;
    bit       killed;
  } sq_entry_t;

  bit          sq_run;
  int unsigned sq_push_pct;
  int unsigned sq_pop_pct;
  int unsigned sq_full_seen [NumStepQueues];
  int unsigned sq_dead_popped [NumStepQueues];

  for (genvar q = 0; q < NumStepQueues; q++) begin : gen_step_queue
    localparam int unsigned Depth = StepDepths[q];

    sq_step_t           step;
    logic               step_valid;
    logic               step_ready;
    logic [NumJobs-1:0] abort;
    logic [NumJobs-1:0] busy;
    logic               head_valid;
    logic               head_dead;
    sq_step_t           head;
    logic               pop;
    sq_entry_t          model [$];

    vz_step_queue #(
      .step_t (sq_step_t),
      .Depth  (Depth),
      .NumJobs(NumJobs),
      .JobW   (JobW)
    ) u_queue (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .step_i      (step),
      .step_valid_i(step_valid),
      .step_ready_o(step_ready),
      .abort_i     (abort),
      .busy_o      (busy),
      .head_valid_o(head_valid),
      .head_dead_o (head_dead),
      .head_o      (head),
      .pop_i       (pop)
    );

    initial begin
      step       = '0;
      step_valid = 1'b0;
      abort      = '0;
      pop        = 1'b0;
    end

    bit after_reset;

    // Inputs change here and the model takes the coming edge. Only the dead
    // flag depends on an input, so it is checked after the new abort mask.
    always @(negedge clk) begin
      logic [NumJobs-1:0] expected_busy;
      bit                 push;
      #(ResetDelay * 2);
      if (cycle == 0) begin
        // before the first edge
      end else if (!rst_n) begin
        model.delete();
        after_reset = 1'b1;
        check(!head_valid && !step_ready && busy == '0, $sformatf(
              "step queue %0d: idle while in reset", Depth));
      end else if (sq_run) begin
        check(head_valid == (model.size() != 0), $sformatf("step queue %0d: head_valid", Depth));
        check(step_ready == (model.size() < Depth && !after_reset), $sformatf(
              "step queue %0d: step_ready", Depth));
        after_reset = 1'b0;
        expected_busy = '0;
        foreach (model[e]) begin
          if (!model[e].killed) expected_busy[model[e].step.job] = 1'b1;
        end
        check(busy == expected_busy, $sformatf(
              "step queue %0d: busy %08h, expected %08h", Depth, busy, expected_busy));
        if (head_valid && model.size() != 0) begin
          check(head == model[0].step, $sformatf(
                "step queue %0d: head %08h, expected %08h", Depth, head, model[0].step));
        end
        if (model.size() == Depth) sq_full_seen[q]++;

        // next inputs
        abort = '0;
        if (rand_below(8) == 0) abort[rand_below(StepHotJobs)] = 1'b1;
        if (rand_below(64) == 0) abort = NumJobs'(rand64());
        step.job   = (rand_below(8) == 0) ? JobW'(rand64()) : JobW'(rand_below(StepHotJobs));
        step.data  = StepDataW'(rand64());
        step_valid = (rand_below(100) < 64'(sq_push_pct));
        pop        = head_valid && (rand_below(100) < 64'(sq_pop_pct));

        #ResetDelay;
        if (model.size() != 0) begin
          check(head_dead == (model[0].killed || abort[model[0].step.job]), $sformatf(
                "step queue %0d: head_dead", Depth));
          if (pop && head_dead) sq_dead_popped[q]++;
        end

        push = step_valid && step_ready;
        foreach (model[e]) begin
          if (abort[model[e].step.job]) model[e].killed = 1'b1;
        end
        if (pop) void'(model.pop_front());
        if (push) model.push_back('{step: step, killed: 1'b0});
      end else begin
        after_reset = 1'b0;
        step_valid  = 1'b0;
        abort       = '0;
        pop         = 1'b0;
      end
    end
  end

  task automatic test_step_queue();
    int unsigned pct[3][2] = '{'{50, 50}, '{90, 30}, '{30, 90}};
    for (int unsigned phase = 0; phase < 3; phase++) begin
      sq_push_pct = pct[phase][0];
      sq_pop_pct  = pct[phase][1];
      sq_run      = 1'b1;
      repeat (StepCycles / 3) @(negedge clk);
    end

    // reset in mid-traffic, then traffic from the first cycle after it
    sq_push_pct = 70;
    sq_pop_pct  = 50;
    @(negedge clk);
    #ResetDelay rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #ResetDelay rst_n = 1'b1;
    repeat (StepCycles / 10) @(negedge clk);
    sq_run = 1'b0;
    @(negedge clk);

    for (int unsigned q = 0; q < NumStepQueues; q++) begin
      check(sq_full_seen[q] != 0 && sq_dead_popped[q] != 0, $sformatf(
            "step queue %0d reached full and popped a dead head", StepDepths[q]));
    end
  endtask

  // ===========================================================================
  // RAMs from macros against the behavioural wrappers
  // ===========================================================================

  bit          ram_fill;
  bit          ram_run;
  bit          ram_filled [NumRams];
  int unsigned ram_reads [NumRams];

  for (genvar m = 0; m < NumRams; m++) begin : gen_ram
    localparam int unsigned Depth = RamDepths[m];
    localparam int unsigned Width = RamWidths[m];
    localparam int unsigned AddrW = $clog2(Depth);

    logic             wr_en;
    logic [AddrW-1:0] wr_addr;
    logic [Width-1:0] wr_data;
    logic             rd_en;
    logic [AddrW-1:0] rd_addr;
    logic [Width-1:0] model_data;
    logic [Width-1:0] tiles_data;

    if (m < NumRams1r1w) begin : gen_1r1w
      vz_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
      ) u_model (
        .clk_i    (clk),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(model_data)
      );

      vz_ram_1r1w_tiles #(
        .Depth(Depth),
        .Width(Width)
      ) u_tiles (
        .clk_i    (clk),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(tiles_data)
      );
    end else begin : gen_sp
      // one port, so a write goes to the read address
      vz_ram_sp #(
        .Depth(Depth),
        .Width(Width)
      ) u_model (
        .clk_i    (clk),
        .en_i     (wr_en || rd_en),
        .we_i     (wr_en),
        .addr_i   (rd_addr),
        .wr_data_i(wr_data),
        .rd_data_o(model_data)
      );

      vz_ram_sp_tiles #(
        .Depth(Depth),
        .Width(Width)
      ) u_tiles (
        .clk_i    (clk),
        .en_i     (wr_en || rd_en),
        .we_i     (wr_en),
        .addr_i   (rd_addr),
        .wr_data_i(wr_data),
        .rd_data_o(tiles_data)
      );
    end

    initial begin
      wr_en   = 1'b0;
      wr_addr = '0;
      wr_data = '0;
      rd_en   = 1'b0;
      rd_addr = '0;
    end

    // Every address is written once before the random traffic, so that no
    // read returns a word the two models hold differently.
    bit          read_seen;
    int unsigned fill_addr;

    always @(negedge clk) begin
      if (read_seen) begin
        check(tiles_data == model_data, $sformatf(
              "ram %0dx%0d: read %0h, expected %0h", Depth, Width, tiles_data, model_data));
      end
      wr_en = 1'b0;
      rd_en = 1'b0;
      for (int unsigned i = 0; i < Width; i++) begin
        wr_data[i] = rand64() % 2 == 1;
      end
      if (ram_fill && fill_addr < Depth) begin
        wr_en   = 1'b1;
        wr_addr = AddrW'(fill_addr);
        rd_addr = AddrW'(fill_addr);
        fill_addr++;
      end else if (ram_fill) begin
        ram_filled[m] = 1'b1;
      end else if (ram_run) begin
        wr_en   = (rand_below(100) < 50);
        rd_en   = (rand_below(100) < 60);
        wr_addr = AddrW'(rand_below(Depth));
        rd_addr = (rand_below(4) == 0) ? wr_addr : AddrW'(rand_below(Depth));
        if (rd_en) begin
          read_seen = 1'b1;
          ram_reads[m]++;
        end
      end
    end
  end

  task automatic test_ram();
    ram_fill = 1'b1;
    for (int unsigned m = 0; m < NumRams; m++) begin
      wait (ram_filled[m]);
    end
    @(negedge clk);
    ram_fill = 1'b0;
    ram_run  = 1'b1;
    repeat (RamCycles) @(negedge clk);
    ram_run = 1'b0;
    repeat (2) @(negedge clk);
    for (int unsigned m = 0; m < NumRams; m++) begin
      check(ram_reads[m] > RamCycles / 2, $sformatf(
            "ram %0dx%0d read often enough", RamDepths[m], RamWidths[m]));
    end
  endtask

  // ===========================================================================
  // Address generator against a model
  // ===========================================================================

  logic              agu_load;
  logic [BaseW-1:0]  agu_base;
  logic [IndexW-1:0] agu_index;
  logic [IndexW-1:0] agu_incr;
  agu_mode_e         agu_mode;
  logic [4:0]        agu_rc_bits;
  logic [IndexW-1:0] agu_mod_len;
  logic              agu_advance;
  logic [BaseW-1:0]  agu_addr;
  logic [IndexW-1:0] agu_index_out;

  vz_agu #(
    .BaseW (BaseW),
    .IndexW(IndexW),
    .Shift (Shift)
  ) u_agu (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .load_i   (agu_load),
    .base_i   (agu_base),
    .index_i  (agu_index),
    .incr_i   (agu_incr),
    .mode_i   (agu_mode),
    .rc_bits_i(agu_rc_bits),
    .mod_len_i(agu_mod_len),
    .advance_i(agu_advance),
    .addr_o   (agu_addr),
    .index_o  (agu_index_out)
  );

  // bit-serial add from the top bit of the window down to bit 0
  function automatic longint unsigned reverse_carry_add(longint unsigned index,
                                                        longint unsigned incr, int unsigned bits);
    longint unsigned result = index;
    int unsigned     carry  = 0;
    for (int i = int'(bits) - 1; i >= 0; i--) begin
      int unsigned sum = int'(index[i]) + int'(incr[i]) + carry;
      result[i] = sum[0];
      carry     = sum >> 1;
    end
    return result;
  endfunction

  function automatic longint unsigned agu_step(longint unsigned index, longint unsigned incr,
                                               agu_mode_e mode, int unsigned rc_bits,
                                               longint unsigned mod_len);
    case (mode)
      ModeModulo:   return (index + incr) % mod_len;
      ModeRevCarry: return reverse_carry_add(index, incr, rc_bits);
      default:      return (index + incr) & 64'hffff_ffff;
    endcase
  endfunction

  function automatic longint unsigned agu_address(longint unsigned base, longint unsigned index);
    return (base + (index << Shift)) & ((64'd1 << BaseW) - 1);
  endfunction

  task automatic agu_idle();
    agu_load    = 1'b0;
    agu_advance = 1'b0;
    agu_base    = '0;
    agu_index   = '0;
    agu_incr    = '0;
    agu_mode    = ModeLinear;
    agu_rc_bits = '0;
    agu_mod_len = '0;
  endtask

  task automatic test_agu();
    longint unsigned base;
    longint unsigned index;
    longint unsigned incr;
    longint unsigned mod_len;
    int unsigned     rc_bits;
    agu_mode_e       mode;
    int unsigned     steps;
    int unsigned     seen [3] = '{0, 0, 0};

    for (int unsigned n = 0; n < AguLoads; n++) begin
      // reset once in mid-stream, then load in the first cycle after it
      if (n == AguLoads / 2) begin
        @(negedge clk);
        agu_idle();
        agu_advance = 1'b1;
        #ResetDelay rst_n = 1'b0;
        @(negedge clk);
        check(agu_index_out == '0 && agu_addr == '0, "agu cleared by reset");
        #ResetDelay rst_n = 1'b1;
      end else begin
        @(negedge clk);
      end

      mode    = agu_mode_e'(rand_below(3));
      base    = rand64() & ((64'd1 << BaseW) - 1);
      mod_len = 1 + rand_below((rand_below(2) == 0) ? 64'd4096 : 64'hffff_ffff);
      rc_bits = int'(rand_below(64'(IndexW)));
      index   = rand64() & 64'hffff_ffff;
      incr    = (rand_below(4) == 0) ? 64'd1 << rand_below(64'(IndexW)) : rand64() & 64'hffff_ffff;
      if (mode == ModeModulo) begin
        index = index % mod_len;
        incr  = incr % mod_len;
      end
      seen[mode]++;

      agu_idle();
      agu_load    = 1'b1;
      agu_base    = BaseW'(base);
      agu_index   = IndexW'(index);
      agu_incr    = IndexW'(incr);
      agu_mode    = mode;
      agu_rc_bits = 5'(rc_bits);
      agu_mod_len = IndexW'(mod_len);

      steps = 1 + int'(rand_below(24));
      repeat (steps) begin
        @(negedge clk);
        agu_idle();
        check(longint'(agu_index_out) == index, $sformatf(
              "agu mode %s: index %08h, expected %08h", mode.name(), agu_index_out, index));
        check(longint'(agu_addr) == agu_address(base, index), $sformatf(
              "agu mode %s: address %012h", mode.name(), agu_addr));
        if (rand_below(4) != 0) begin
          agu_advance = 1'b1;
          index       = agu_step(index, incr, mode, rc_bits, mod_len);
        end
      end
    end
    @(negedge clk);
    agu_idle();
    check(seen[0] != 0 && seen[1] != 0 && seen[2] != 0, "agu ran every mode");
  endtask

  // ===========================================================================
  // RAM wrapper: a read and a write of one address in one cycle
  // ===========================================================================

  // The scrubber relies on the old word coming back, so a client word
  // written in the scrub read's cycle is seen as dirty, never lost.
  localparam int unsigned RamDepth = 16;
  localparam int unsigned RamW     = 39;

  logic                        ram_wr_en;
  logic [$clog2(RamDepth)-1:0] ram_wr_addr;
  logic [RamW-1:0]             ram_wr_data;
  logic                        ram_rd_en;
  logic [$clog2(RamDepth)-1:0] ram_rd_addr;
  logic [RamW-1:0]             ram_rd_data;

  vz_ram_1r1w #(
    .Depth(RamDepth),
    .Width(RamW)
  ) u_ram (
    .clk_i    (clk),
    .wr_en_i  (ram_wr_en),
    .wr_addr_i(ram_wr_addr),
    .wr_data_i(ram_wr_data),
    .rd_en_i  (ram_rd_en),
    .rd_addr_i(ram_rd_addr),
    .rd_data_o(ram_rd_data)
  );

  task automatic ram_cycle(bit wr, int unsigned wa, logic [RamW-1:0] wd, bit rd, int unsigned ra);
    @(negedge clk);
    ram_wr_en   = wr;
    ram_wr_addr = wa[$clog2(RamDepth)-1:0];
    ram_wr_data = wd;
    ram_rd_en   = rd;
    ram_rd_addr = ra[$clog2(RamDepth)-1:0];
    @(negedge clk);
    ram_wr_en = 1'b0;
    ram_rd_en = 1'b0;
  endtask

  task automatic test_ram_old_word();
    logic [RamW-1:0] old_word;
    logic [RamW-1:0] new_word;
    for (int unsigned a = 0; a < RamDepth; a++) begin
      old_word = RamW'(rand64());
      new_word = RamW'(rand64());
      ram_cycle(1'b1, a, old_word, 1'b0, 0);
      ram_cycle(1'b1, a, new_word, 1'b1, a);
      check(ram_rd_data == old_word, $sformatf("ram: read beside a write of address %0d gives %h, old %h",
                                               a, ram_rd_data, old_word));
      ram_cycle(1'b0, 0, '0, 1'b1, a);
      check(ram_rd_data == new_word, $sformatf("ram: address %0d reads %h after the write of %h", a,
                                               ram_rd_data, new_word));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    cycle    = 0;
    rng      = Seed;
    passed   = 0;
    failed   = 0;
    fifo_run = 1'b0;
    sq_run   = 1'b0;
    ram_fill = 1'b0;
    ram_run  = 1'b0;
    rst_n    = 1'b0;
    ecc_data = '0;
    ecc_rx   = '0;
    ram_wr_en = 1'b0;
    ram_rd_en = 1'b0;
    agu_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (selected("secded")) test_secded();
    if (selected("fifo")) test_fifo();
    if (selected("agu")) test_agu();
    if (selected("ram")) test_ram();
    if (selected("ram_old_word")) test_ram_old_word();
    if (selected("step_queue")) test_step_queue();
    end_tests();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
