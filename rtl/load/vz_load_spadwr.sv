// =============================================================================
// vz_load_spadwr.sv : scratchpad write client and descriptor beat output
// =============================================================================

module vz_load_spadwr
  import vz_pkg::*;
  import vz_load_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // skid buffer heads
  input  logic       [AxiPorts-1:0][1:0]        head_valid_i,
  input  load_beat_t [AxiPorts-1:0][1:0]        head_i,
  output logic       [AxiPorts-1:0][1:0]        pop_o,

  // scratchpad write client
  output spad_wr_req_t                          spad_wr_req_o,
  input  logic                                  spad_wr_gnt_i,
  output logic       [NumGroups-1:0]            wr_valid_o,
  output logic       [NumGroups-1:0][WrTagW-1:0] wr_entry_o,

  // descriptor beats
  output desc_beat_t                            desc_beat_o
);

  // verilog_format: off
  localparam int unsigned PortW  = $clog2(AxiPorts);
  localparam int unsigned NumCand = 2 * AxiPorts;
  localparam int unsigned BeatShift = $clog2(BeatWords);
  // verilog_format: on

  // One beat fills the 16 banks of one group, so a request holds at most one
  // beat per group and never conflicts with itself. The request sits in
  // registers and is refilled when granted or empty; a beat of the request
  // never depends on the grant of the same cycle.
  logic [NumGroups-1:0]                          slot_valid_q;
  logic [NumGroups-1:0][SpadRowW-1:0]            slot_row_q;
  logic [NumGroups-1:0][WrTagW-1:0]              slot_entry_q;
  logic [NumGroups-1:0][BeatWords-1:0][WordW-1:0] slot_data_q;
  logic [PortW-1:0]                              rr_q;
  logic                                          load;

  assign load = !(|slot_valid_q) || spad_wr_gnt_i;

  // ===========================================================================
  // Beat choice
  // ===========================================================================

  logic       [AxiPorts-1:0][1:0] take;
  logic       [NumCand-1:0]       cand_take;
  load_beat_t [NumCand-1:0]       cand;
  logic       [NumGroups-1:0]     used;
  logic                           desc_taken;

  always_comb begin
    logic [PortW-1:0] p;
    logic             ok;
    used       = '0;
    desc_taken = 1'b0;
    take       = '0;
    for (int unsigned i = 0; i < AxiPorts; i++) begin
      p = rr_q + PortW'(i);
      for (int unsigned h = 0; h < 2; h++) begin
        ok = head_valid_i[p][h] && ((h == 0) || take[p][0]);
        if (head_i[p][h].desc) begin
          ok = ok && !desc_taken;
        end else begin
          ok = ok && !used[head_i[p][h].group];
        end
        if (ok) begin
          take[p][h] = 1'b1;
          if (head_i[p][h].desc) begin
            desc_taken = 1'b1;
          end else begin
            used[head_i[p][h].group] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar p = 0; p < AxiPorts; p++) begin : gen_pop
    for (genvar h = 0; h < 2; h++) begin : gen_cand
      assign cand[2*p+h]      = head_i[p][h];
      assign cand_take[2*p+h] = take[p][h];
    end
    assign pop_o[p] = load ? (2'(take[p][0]) + 2'(take[p][1])) : 2'd0;
  end

  // ===========================================================================
  // Request slots
  // ===========================================================================

  logic [NumGroups-1:0]                           slot_valid_d;
  logic [NumGroups-1:0][SpadRowW-1:0]             slot_row_d;
  logic [NumGroups-1:0][WrTagW-1:0]               slot_entry_d;
  logic [NumGroups-1:0][BeatWords-1:0][WordW-1:0] slot_data_d;

  always_comb begin
    logic hit;
    slot_valid_d = '0;
    slot_row_d   = '0;
    slot_entry_d = '0;
    slot_data_d  = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      for (int unsigned c = 0; c < NumCand; c++) begin
        hit = cand_take[c] && !cand[c].desc && (cand[c].group == GroupW'(g));
        slot_valid_d[g] = slot_valid_d[g] | hit;
        slot_row_d[g]   = slot_row_d[g] | ({SpadRowW{hit}} & cand[c].row);
        slot_entry_d[g] = slot_entry_d[g] | ({WrTagW{hit}} & cand[c].entry);
        slot_data_d[g]  = slot_data_d[g] | ({AxiDataW{hit}} & cand[c].data);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      rr_q         <= '0;
    end else if (load) begin
      slot_valid_q <= slot_valid_d;
      rr_q         <= rr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      slot_row_q   <= slot_row_d;
      slot_entry_q <= slot_entry_d;
      slot_data_q  <= slot_data_d;
    end
  end

  always_comb begin
    spad_wr_req_o       = '0;
    spad_wr_req_o.valid = |slot_valid_q;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      spad_wr_req_o.en[b]   = slot_valid_q[b>>BeatShift];
      spad_wr_req_o.row[b]  = slot_row_q[b>>BeatShift];
      spad_wr_req_o.data[b] = slot_data_q[b>>BeatShift][b&(BeatWords-1)];
    end
  end

  assign wr_valid_o = spad_wr_gnt_i ? slot_valid_q : '0;
  assign wr_entry_o = slot_entry_q;

  // ===========================================================================
  // Descriptor beats
  // ===========================================================================

  // scratchpad fields of a descriptor beat are unused
  /* verilator lint_off UNUSEDSIGNAL */
  load_beat_t desc_sel;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    desc_sel = '0;
    for (int unsigned c = 0; c < NumCand; c++) begin
      if (cand_take[c] && cand[c].desc) begin
        desc_sel = cand[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_beat_o <= '0;
    end else begin
      desc_beat_o.valid <= load && desc_taken;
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

  a_gnt_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({spad_wr_gnt_i, head_valid_i}));

  a_gnt_requested: assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_wr_gnt_i |-> spad_wr_req_o.valid);

  a_req_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_wr_req_o.valid && !spad_wr_gnt_i |=> $stable(spad_wr_req_o));

  a_pop_in_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take & ~{AxiPorts{2'b01}} & ~(take << 1)) == '0);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
