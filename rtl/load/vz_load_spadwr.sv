// =============================================================================
// vz_load_spadwr.sv : scratchpad write client and descriptor beat output
// =============================================================================

module vz_load_spadwr
  import vz_pkg::*;
  import vz_load_pkg::*;
#(
  // longest wait of a presented beat that the scratchpad allows
  parameter int unsigned XferWaitBound = SpadYieldAfter + 1
) (
  input  logic                                                     clk_i,
  input  logic                                                     rst_ni,

  // skid buffers of the ports
  input  logic       [AxiPorts-1:0][SkidDepth-1:0]                 skid_valid_i,
  input  load_beat_t [AxiPorts-1:0][SkidDepth-1:0]                 skid_beat_i,
  input  logic       [AxiPorts-1:0][SkidDepth-1:0][SkidDepth-1:0]  skid_older_i,
  output logic       [AxiPorts-1:0][SkidDepth-1:0]                 skid_take_o,

  // scratchpad write client, one grant per group
  output spad_wr_req_t                                             spad_wr_req_o,
  input  logic       [NumGroups-1:0]                               spad_wr_gnt_i,
  output logic       [NumGroups-1:0]                               wr_valid_o,
  output logic       [NumGroups-1:0][WrTagW-1:0]                   wr_entry_o,
  output logic       [NumGroups-1:0]                               late_o,

  // descriptor beats
  output desc_beat_t                                               desc_beat_o
);

  // verilog_format: off
  localparam int unsigned PortW     = $clog2(AxiPorts);
  localparam int unsigned NumClass  = NumGroups + 1;
  localparam int unsigned DescClass = NumGroups;
  localparam int unsigned PortTakes = 2;
  localparam int unsigned BeatShift = $clog2(BeatWords);
  localparam int unsigned AgeW      = 6;
  // verilog_format: on

  typedef struct packed {
    logic [SpadRowW-1:0] row;
    logic [WrTagW-1:0]   entry;
    logic [AxiDataW-1:0] data;
  } group_beat_t;

  // groups of 16 banks, then the descriptor port
  function automatic logic [NumClass-1:0] class_of(input logic desc, input logic [GroupW-1:0] group);
    logic [NumClass-1:0] cls;
    cls = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      cls[g] = !desc && (group == GroupW'(g));
    end
    cls[DescClass] = desc;
    return cls;
  endfunction

  // ===========================================================================
  // Group queues
  // ===========================================================================

  // Each group holds up to two beats and presents its oldest one. A group
  // with room takes one beat per cycle, so the choice below depends only on
  // registered state and never on the grant of the same cycle.
  logic        [NumGroups-1:0][GroupDepth-1:0] q_valid_q;
  group_beat_t [NumGroups-1:0][GroupDepth-1:0] q_beat_q;
  logic        [NumGroups-1:0]                 want;
  logic        [NumGroups-1:0]                 head_valid;

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      want[g]       = !q_valid_q[g][GroupDepth-1];
      head_valid[g] = q_valid_q[g][0];
    end
  end

  // ===========================================================================
  // Class heads
  // ===========================================================================

  // The oldest beat of every class in every port, and the age order of those
  // heads, depend only on the skid buffers and are formed beside the choice.
  logic [AxiPorts-1:0][SkidDepth-1:0][NumClass-1:0] entry_class;
  logic [AxiPorts-1:0][NumClass-1:0][SkidDepth-1:0] head;
  logic [AxiPorts-1:0][NumClass-1:0]                has_head;
  logic [AxiPorts-1:0][NumClass-1:0][NumClass-1:0]  head_older;

  always_comb begin
    for (int unsigned p = 0; p < AxiPorts; p++) begin
      for (int unsigned e = 0; e < SkidDepth; e++) begin
        entry_class[p][e] = skid_valid_i[p][e] ? class_of(skid_beat_i[p][e].desc, skid_beat_i[p][e].group) : '0;
      end
    end
  end

  for (genvar p = 0; p < AxiPorts; p++) begin : gen_heads
    logic [NumClass-1:0][SkidDepth-1:0] ahead_of;

    always_comb begin
      for (int unsigned c = 0; c < NumClass; c++) begin
        for (int unsigned e = 0; e < SkidDepth; e++) begin
          head[p][c][e] = entry_class[p][e][c];
          for (int unsigned o = 0; o < SkidDepth; o++) begin
            if (entry_class[p][o][c] && skid_older_i[p][o][e]) begin
              head[p][c][e] = 1'b0;
            end
          end
        end
        has_head[p][c] = (head[p][c] != '0);
      end
    end

    // entries that the head of class c is older than
    always_comb begin
      for (int unsigned c = 0; c < NumClass; c++) begin
        for (int unsigned e = 0; e < SkidDepth; e++) begin
          ahead_of[c][e] = 1'b0;
          for (int unsigned o = 0; o < SkidDepth; o++) begin
            ahead_of[c][e] = ahead_of[c][e] | (head[p][c][o] && skid_older_i[p][o][e]);
          end
        end
      end
    end

    always_comb begin
      for (int unsigned c = 0; c < NumClass; c++) begin
        for (int unsigned d = 0; d < NumClass; d++) begin
          head_older[p][c][d] = ((ahead_of[c] & head[p][d]) != '0);
        end
      end
    end
  end

  // ===========================================================================
  // Longest-waiting heads
  // ===========================================================================

  // Every skid entry counts the cycles since its beat came, saturating. A
  // class takes its beat from the port whose head has waited longest, and
  // ports whose heads tie are left to the rotation below. A beat that waits
  // in a group is therefore never passed by later beats of other ports.
  logic [AxiPorts-1:0][SkidDepth-1:0][AgeW-1:0] age_q;
  logic [AxiPorts-1:0][NumClass-1:0][AgeW-1:0]  head_age;
  logic [AxiPorts-1:0][NumClass-1:0]            first;

  always_comb begin
    for (int unsigned p = 0; p < AxiPorts; p++) begin
      for (int unsigned c = 0; c < NumClass; c++) begin
        head_age[p][c] = '0;
        for (int unsigned e = 0; e < SkidDepth; e++) begin
          head_age[p][c] = head_age[p][c] | ({AgeW{head[p][c][e]}} & age_q[p][e]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < AxiPorts; p++) begin
      for (int unsigned c = 0; c < NumClass; c++) begin
        first[p][c] = has_head[p][c];
        for (int unsigned o = 0; o < AxiPorts; o++) begin
          if (has_head[o][c] && (head_age[o][c] > head_age[p][c])) begin
            first[p][c] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int unsigned p = 0; p < AxiPorts; p++) begin
        for (int unsigned e = 0; e < SkidDepth; e++) begin
          if (!skid_valid_i[p][e] || skid_take_o[p][e]) begin
            age_q[p][e] <= '0;
          end else if (age_q[p][e] != '1) begin
            age_q[p][e] <= age_q[p][e] + 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Beat choice
  // ===========================================================================

  // The ports are visited in rotating order. Each takes its oldest beat for an
  // open class that it heads, then its oldest beat for another, so every
  // group and the descriptor port get at most one beat per cycle. A port's
  // two takes are the open heads with no older open head and with exactly
  // one, and only the open classes pass from port to port. The chain is
  // formed for every starting port and the register picks one at the end.
  logic [PortW-1:0]                                                rr_q;
  logic [AxiPorts-1:0]                                             rr_first;
  logic [AxiPorts-1:0][AxiPorts-1:0][PortTakes-1:0][NumClass-1:0] chain_class;
  logic [AxiPorts-1:0][PortTakes-1:0][SkidDepth-1:0]               sel;
  load_beat_t [AxiPorts-1:0][PortTakes-1:0]                        pick;
  logic [AxiPorts-1:0][PortTakes-1:0][NumClass-1:0]                pick_class;

  always_comb begin
    for (int unsigned s = 0; s < AxiPorts; s++) begin
      rr_first[s] = (rr_q == PortW'(s));
    end
  end

  for (genvar s = 0; s < AxiPorts; s++) begin : gen_chain
    always_comb begin
      logic [NumClass-1:0] open;
      logic [NumClass-1:0] ready;
      logic [NumClass-1:0] ahead;
      logic                none_ahead;
      logic                many_ahead;
      int unsigned         p;
      open = {1'b1, want};
      for (int unsigned i = 0; i < AxiPorts; i++) begin
        p     = (s + i) % AxiPorts;
        ready = first[p] & open;
        for (int unsigned c = 0; c < NumClass; c++) begin
          for (int unsigned d = 0; d < NumClass; d++) begin
            ahead[d] = ready[d] && head_older[p][d][c];
          end
          none_ahead = (ahead == '0);
          many_ahead = 1'b0;
          for (int unsigned d = 0; d < NumClass; d++) begin
            for (int unsigned d2 = d + 1; d2 < NumClass; d2++) begin
              many_ahead = many_ahead | (ahead[d] && ahead[d2]);
            end
          end
          chain_class[s][p][0][c] = ready[c] && none_ahead;
          chain_class[s][p][1][c] = ready[c] && !none_ahead && !many_ahead;
        end
        open = open & ~chain_class[s][p][0] & ~chain_class[s][p][1];
      end
    end
  end

  // the two beats of every port, one-hot selects
  always_comb begin
    for (int unsigned p = 0; p < AxiPorts; p++) begin
      for (int unsigned k = 0; k < PortTakes; k++) begin
        pick_class[p][k] = '0;
        for (int unsigned s = 0; s < AxiPorts; s++) begin
          pick_class[p][k] = pick_class[p][k] | ({NumClass{rr_first[s]}} & chain_class[s][p][k]);
        end
        sel[p][k] = '0;
        for (int unsigned c = 0; c < NumClass; c++) begin
          sel[p][k] = sel[p][k] | ({SkidDepth{pick_class[p][k][c]}} & head[p][c]);
        end
        pick[p][k] = '0;
        for (int unsigned e = 0; e < SkidDepth; e++) begin
          pick[p][k] = pick[p][k] | ({$bits(load_beat_t){sel[p][k][e]}} & skid_beat_i[p][e]);
        end
      end
      skid_take_o[p] = sel[p][0] | sel[p][1];
    end
  end

  // ===========================================================================
  // Group queue update
  // ===========================================================================

  logic        [NumGroups-1:0]                 push;
  group_beat_t [NumGroups-1:0]                 push_beat;
  logic        [NumGroups-1:0][GroupDepth-1:0] q_valid_d;
  group_beat_t [NumGroups-1:0][GroupDepth-1:0] q_beat_d;
  logic        [NumGroups-1:0]                 pop;

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      push[g]      = 1'b0;
      push_beat[g] = '0;
      for (int unsigned p = 0; p < AxiPorts; p++) begin
        for (int unsigned k = 0; k < PortTakes; k++) begin
          if (pick_class[p][k][g]) begin
            push[g]            = 1'b1;
            push_beat[g].row   = push_beat[g].row | pick[p][k].row;
            push_beat[g].entry = push_beat[g].entry | pick[p][k].entry;
            push_beat[g].data  = push_beat[g].data | pick[p][k].data;
          end
        end
      end
    end
  end

  assign pop = spad_wr_gnt_i & head_valid;

  // a granted head leaves, the queue closes up, a new beat takes the first hole
  always_comb begin
    logic placed;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      q_valid_d[g] = q_valid_q[g];
      q_beat_d[g]  = q_beat_q[g];
      if (pop[g]) begin
        for (int unsigned s = 0; s < GroupDepth - 1; s++) begin
          q_valid_d[g][s] = q_valid_q[g][s+1];
          q_beat_d[g][s]  = q_beat_q[g][s+1];
        end
        q_valid_d[g][GroupDepth-1] = 1'b0;
      end
      placed = 1'b0;
      for (int unsigned s = 0; s < GroupDepth; s++) begin
        if (push[g] && !placed && !q_valid_d[g][s]) begin
          q_valid_d[g][s] = 1'b1;
          q_beat_d[g][s]  = push_beat[g];
          placed          = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_valid_q <= '0;
      rr_q      <= '0;
    end else begin
      q_valid_q <= q_valid_d;
      rr_q      <= rr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    q_beat_q <= q_beat_d;
  end

  // ===========================================================================
  // Scratchpad request
  // ===========================================================================

  always_comb begin
    spad_wr_req_o       = '0;
    spad_wr_req_o.valid = |head_valid;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      spad_wr_req_o.en[b]   = head_valid[b>>BeatShift];
      spad_wr_req_o.row[b]  = q_beat_q[b>>BeatShift][0].row;
      spad_wr_req_o.data[b] = q_beat_q[b>>BeatShift][0].data[WordW*(b&(BeatWords-1))+:WordW];
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      wr_valid_o[g] = spad_wr_gnt_i[g] && head_valid[g];
      wr_entry_o[g] = q_beat_q[g][0].entry;
    end
  end

  // ===========================================================================
  // Waits of the group heads
  // ===========================================================================

  // Each group counts the cycles in which its head was refused, as the
  // scratchpad does, and clears on the grant. The write side is blocked only
  // by the clear sweep, which ends before any job is admitted, so every
  // refusal counts. The group is late once that count, this cycle included,
  // passes the bound, which only a scratchpad that breaks its bound allows.
  localparam int unsigned WaitW = $clog2(XferWaitBound + 2);

  logic [NumGroups-1:0][WaitW-1:0] wait_q;
  logic [NumGroups-1:0]            lost;

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      lost[g]   = head_valid[g] && !spad_wr_gnt_i[g];
      late_o[g] = (wait_q[g] > WaitW'(XferWaitBound)) ||
                  ((wait_q[g] == WaitW'(XferWaitBound)) && lost[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned g = 0; g < NumGroups; g++) begin
        if (!lost[g]) begin
          wait_q[g] <= '0;
        end else if (wait_q[g] != '1) begin
          wait_q[g] <= wait_q[g] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Descriptor beats
  // ===========================================================================

  // scratchpad fields of a descriptor beat are unused
  /* verilator lint_off UNUSEDSIGNAL */
  load_beat_t desc_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       desc_taken;

  always_comb begin
    desc_sel   = '0;
    desc_taken = 1'b0;
    for (int unsigned p = 0; p < AxiPorts; p++) begin
      for (int unsigned k = 0; k < PortTakes; k++) begin
        desc_sel   = desc_sel | ({$bits(load_beat_t){pick_class[p][k][DescClass]}} & pick[p][k]);
        desc_taken = desc_taken | pick_class[p][k][DescClass];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_beat_o <= '0;
    end else begin
      desc_beat_o.valid <= desc_taken;
      desc_beat_o.slot  <= desc_sel.slot;
      desc_beat_o.beat  <= desc_sel.beat;
      desc_beat_o.err   <= desc_sel.err;
      desc_beat_o.data  <= desc_sel.data;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  logic [NumClass-1:0] class_count_ok;

  always_comb begin
    for (int unsigned c = 0; c < NumClass; c++) begin
      int unsigned n;
      n = 0;
      for (int unsigned p = 0; p < AxiPorts; p++) begin
        for (int unsigned k = 0; k < PortTakes; k++) begin
          n += int'(pick_class[p][k][c]);
        end
      end
      class_count_ok[c] = (n <= 1);
    end
  end

  a_gnt_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({spad_wr_gnt_i, skid_valid_i}));

  a_gnt_requested: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (spad_wr_gnt_i & ~head_valid) == '0);

  a_one_per_class: assert property (@(posedge clk_i) disable iff (!rst_ni)
    class_count_ok == '1);

  a_take_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (skid_take_o & ~skid_valid_i) == '0);

  // a class takes a head that no other port's head of that class outwaited
  for (genvar p = 0; p < AxiPorts; p++) begin : gen_port_checks
    for (genvar o = 0; o < AxiPorts; o++) begin : gen_other
      for (genvar c = 0; c < NumClass; c++) begin : gen_class
        a_take_longest: assert property (@(posedge clk_i) disable iff (!rst_ni)
          (pick_class[p][0][c] || pick_class[p][1][c]) && has_head[o][c] |->
            head_age[p][c] >= head_age[o][c]);
      end
    end
  end

  for (genvar g = 0; g < NumGroups; g++) begin : gen_group_checks
    a_push_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
      push[g] |-> want[g]);

    a_head_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid[g] && !spad_wr_gnt_i[g] |=> head_valid[g] && $stable(q_beat_q[g][0]));

    a_queue_packed: assert property (@(posedge clk_i) disable iff (!rst_ni)
      q_valid_q[g][GroupDepth-1] |-> q_valid_q[g][0]);

    a_wait_presented: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wait_q[g] != '0) |-> head_valid[g]);
  end

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
