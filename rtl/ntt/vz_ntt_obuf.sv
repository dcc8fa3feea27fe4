// =============================================================================
// vz_ntt_obuf.sv : NTT result buffer and scratchpad write client
// =============================================================================

// Results queue in a RAM and reach the write request through two flop
// stages, the head (presented) and a skid. A RAM read is started only when
// its word will find one of the two stages free one cycle later, counting a
// head that leaves in the same cycle. Writes of a dropped limb leave the
// head without a request.
module vz_ntt_obuf
  import vz_pkg::*;
  import vz_ntt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // results
  input logic               push_valid_i,
  input beat_t              push_beat_i,
  input rword_t [Lanes-1:0] push_data_i,

  // limbs, dead flags now and at the coming edge
  input ctx_t [NumCtx-1:0] ctx_i,
  input logic [NumCtx-1:0] ctx_dead_i,
  input logic [NumCtx-1:0] ctx_dead_next_i,

  // scratchpad write client
  output spad_wr_req_t spad_wr_req_o,
  input  logic         spad_wr_gnt_i,

  // leaving beats and their check
  output logic                pop_o,
  output logic     [CtxW-1:0] pop_ctx_o,
  output ctx_err_t            err_o
);

  // the slot base is computed on entry, which keeps it off the RAM read path
  typedef struct packed {
    beat_t               beat;
    logic [RelAddrW-1:0] slot_base;
    rword_t [Lanes-1:0]  data;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned PtrW = $clog2(OutDepth);
  localparam int unsigned CountW = $clog2(OutDepth + 1);

  // RAM groups of whole 64-bit macros, the register file that the RAM
  // wrapper picks at this depth, so that the split adds no macro
  localparam int unsigned MacroW = 64;
  localparam int unsigned Groups = 8;
  localparam int unsigned GroupMacros = ((EntryW + MacroW - 1) / MacroW + Groups - 1) / Groups;
  localparam int unsigned RamGroupW = GroupMacros * MacroW;
  localparam int unsigned RamLastW = EntryW - (Groups - 1) * RamGroupW;

  if (EntryW <= (Groups - 1) * RamGroupW || RamLastW > RamGroupW) begin : gen_group_check
    $error("vz_ntt_obuf: the entry does not split into the RAM groups");
  end

  // ===========================================================================
  // RAM queue
  // ===========================================================================

  logic                  ram_rd;
  logic   [  Groups-1:0] group_rd;
  logic   [    PtrW-1:0] wr_ptr_q;
  logic   [    PtrW-1:0] rd_ptr_q;
  logic   [  CountW-1:0] count_q;
  logic                  inflight_q;
  logic   [RelAddrW-1:0] push_base;
  entry_t                push_entry;
  entry_t                ram_entry;
  logic   [  EntryW-1:0] push_bits;
  logic   [  EntryW-1:0] ram_bits;

  // the slot base needs the slots and size of the limb
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                  push_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  assign push_ctx = ctx_i[push_beat_i.ctx];
  assign push_base = RelAddrW'(dest_slot(
      push_ctx.slots, push_ctx.log_n, push_beat_i.pass
  )) << push_ctx.log_n;
  assign push_entry = '{beat: push_beat_i, slot_base: push_base, data: push_data_i};

  assign push_bits = push_entry;
  assign ram_entry = ram_bits;

  // each group reads with its own enable
  for (genvar g = 0; g < Groups; g++) begin : gen_group
    localparam int unsigned Width = (g == Groups - 1) ? RamLastW : RamGroupW;

    vz_ram_1r1w #(
      .Depth(OutDepth),
      .Width(Width)
    ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (push_valid_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(push_bits[g*RamGroupW+:Width]),
      .rd_en_i  (group_rd[g]),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ram_bits[g*RamGroupW+:Width])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= ram_rd;
      count_q    <= count_q + CountW'(push_valid_i) - CountW'(ram_rd);
      if (push_valid_i) begin
        wr_ptr_q <= (wr_ptr_q == PtrW'(OutDepth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (ram_rd) begin
        rd_ptr_q <= (rd_ptr_q == PtrW'(OutDepth - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Skid and head
  // ===========================================================================

  logic   skid_valid_q;
  entry_t skid_q;
  logic   head_valid_q;
  entry_t head_q;
  logic   head_drop;
  logic   pop;
  logic   head_free;
  logic   head_load;
  logic   head_valid_next;
  entry_t head_next;
  logic   skid_load;
  logic   skid_keep;
  logic   skid_valid_next;

  assign head_drop = ctx_dead_i[head_q.beat.ctx];
  assign pop = head_valid_q && (head_drop || spad_wr_gnt_i);
  assign head_free = !head_valid_q || pop;
  assign head_load = head_free && (skid_valid_q || inflight_q);
  assign head_valid_next = head_free ? head_load : head_valid_q;
  assign head_next = skid_valid_q ? skid_q : ram_entry;
  assign skid_keep = skid_valid_q && !head_free;
  assign skid_load = inflight_q && (skid_valid_q ? head_free : !head_free);
  assign skid_valid_next = skid_keep || skid_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_next;
      head_valid_q <= head_valid_next;
    end
  end

  // ===========================================================================
  // RAM read
  // ===========================================================================

  // Two stages hold at most two words, counting the one in the RAM output,
  // so a read is started while they hold at most one word after this cycle's
  // pop. Both answers, without and with a pop, are registered a cycle ahead,
  // once for the count and once per RAM group, so that the write grant only
  // selects between them in front of the macro enables. Every copy steps
  // from its own read, so that synthesis cannot merge the copies.
  logic [  Groups:0] rd_stay_q;
  logic [  Groups:0] rd_pop_q;
  logic [  Groups:0] copy_rd;
  logic [       1:0] stages_next;
  logic [CountW-1:0] count_in;
  logic              stay_after_read;
  logic              stay_after_idle;
  logic              pop_after_read;
  logic              pop_after_idle;

  assign copy_rd         = pop ? rd_pop_q : rd_stay_q;
  assign group_rd        = copy_rd[Groups-1:0];
  assign ram_rd          = copy_rd[Groups];

  // the next cycle's stages hold these words and, after a read, the RAM output
  assign stages_next     = 2'(head_valid_next) + 2'(skid_valid_next);
  assign count_in        = count_q + CountW'(push_valid_i);
  assign stay_after_read = (count_in != CountW'(1)) && (stages_next == 2'd0);
  assign stay_after_idle = (count_in != '0) && (stages_next <= 2'd1);
  assign pop_after_read  = (count_in != CountW'(1)) && (stages_next <= 2'd1);
  assign pop_after_idle  = (count_in != '0);

  for (genvar i = 0; i <= Groups; i++) begin : gen_rd_copy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_stay_q[i] <= 1'b0;
        rd_pop_q[i]  <= 1'b0;
      end else begin
        rd_stay_q[i] <= copy_rd[i] ? stay_after_read : stay_after_idle;
        rd_pop_q[i]  <= copy_rd[i] ? pop_after_read : pop_after_idle;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_load) begin
      skid_q <= ram_entry;
    end
  end

  // The request valid is registered from the next head and the next dead
  // flags, so that it reaches the scratchpad arbiter straight from a flop.
  logic            req_valid_q;
  logic [CtxW-1:0] head_ctx_next;

  assign head_ctx_next = head_load ? head_next.beat.ctx : head_q.beat.ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= head_valid_next && !ctx_dead_next_i[head_ctx_next];
    end
  end

  // ===========================================================================
  // Write addresses
  // ===========================================================================

  // write addresses need the region and size of the limb
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                              next_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Quarters-1:0][QuarterW-1:0] quarter_group;
  logic [NumBanks-1:0]               bank_en;
  logic [NumBanks-1:0][SpadRowW-1:0] bank_row;

  assign next_ctx = ctx_i[head_next.beat.ctx];

  vz_ntt_agen u_agen (
    .region_i       (next_ctx.region),
    .slot_base_i    (head_next.slot_base),
    .log_n_i        (next_ctx.log_n),
    .pattern_i      (wr_pattern(head_next.beat.single, head_next.beat.inv)),
    .beat_i         (head_next.beat.beat),
    /* verilator lint_off PINCONNECTEMPTY */
    .group_valid_o  (),
    /* verilator lint_on PINCONNECTEMPTY */
    /* verilator lint_off PINCONNECTEMPTY */
    .group_quarter_o(),
    /* verilator lint_on PINCONNECTEMPTY */
    .quarter_group_o(quarter_group),
    .bank_en_o      (bank_en),
    .bank_row_o     (bank_row)
  );

  pattern_e                              head_pattern_q;
  logic     [Quarters-1:0][QuarterW-1:0] head_group_q;
  logic     [NumBanks-1:0]               head_en_q;
  logic     [NumBanks-1:0][SpadRowW-1:0] head_row_q;

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q         <= head_next;
      head_pattern_q <= wr_pattern(head_next.beat.single, head_next.beat.inv);
      head_group_q   <= quarter_group;
      head_en_q      <= bank_en;
      head_row_q     <= bank_row;
    end
  end

  // ===========================================================================
  // Bank data
  // ===========================================================================

  // bank {quarter, b} takes word b of the group placed in that quarter:
  //   row   group g word b is lane 32*g[0] + b
  //   quad  group g word b is lane 4*b[3:0] + 2*g[0] + g[1]
  //   half  group g word b is lane 4*b[4:1] + 2*g[0] + b[0]
  rword_t [NumBanks-1:0]            bank_word;
  logic   [NumBanks-1:0][WordW-1:0] bank_data;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    localparam int unsigned Quarter = bank / QuarterSize;
    localparam int unsigned B = bank % QuarterSize;

    logic [QuarterW-1:0] g;

    assign g = head_group_q[Quarter];

    always_comb begin
      unique case (head_pattern_q)
        PatQuad: bank_word[bank] = head_q.data[{4'(B%16), g[0], g[1]}];
        PatHalf: bank_word[bank] = head_q.data[{4'(B/2), g[0], 1'(B%2)}];
        default: bank_word[bank] = head_q.data[{g[0], 5'(B)}];
      endcase
    end

    assign bank_data[bank] = bank_word[bank].value;
  end

  assign spad_wr_req_o = '{
          valid: req_valid_q,
          en: head_en_q,
          row: head_row_q,
          data: bank_data
      };

  assign pop_o = pop;
  assign pop_ctx_o = head_q.beat.ctx;

  // ===========================================================================
  // Write check
  // ===========================================================================

  logic [WordW-1:0]    head_modulus;
  logic [NumBanks-1:0] bank_bad;

  assign head_modulus = ctx_i[head_q.beat.ctx].modulus.q;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_check
    assign bank_bad[bank] = head_en_q[bank] && ((vz_res127(
        bank_word[bank].value
    ) != bank_word[bank].res) || (bank_word[bank].value >= head_modulus));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o.valid  <= pop && !head_drop && (|bank_bad);
      err_o.ctx    <= head_q.beat.ctx;
      err_o.cause  <= CauseResidue;
      err_o.detail <= {8'(SrcWrite), 40'b0, 3'(head_q.beat.pass), 3'b0, BeatW'(head_q.beat.beat)};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {push_valid_i, spad_wr_gnt_i}
  ));

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_valid_i |-> (count_q < CountW'(OutDepth)) || ram_rd);

  a_stage_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inflight_q |-> (head_free || !skid_valid_q));

  a_no_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_wr_req_o.valid |-> ($countones(
      spad_wr_req_o.en
  ) == Lanes));

  a_valid_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_q == (head_valid_q && !ctx_dead_i[head_q.beat.ctx]));

  // the read decided a cycle ahead is the one the occupancy asks for now
  a_read_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_rd == ((count_q != '0) &&
               ((2'(head_valid_q) + 2'(skid_valid_q) + 2'(inflight_q) - 2'(pop)) <= 2'd1)));

  a_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_rd == {(Groups + 1) {ram_rd}});

  a_gnt_on_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_wr_gnt_i |-> spad_wr_req_o.valid);

  a_hold_until_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_wr_req_o.valid && !spad_wr_gnt_i |=> head_valid_q && $stable(
      head_q
  ));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
