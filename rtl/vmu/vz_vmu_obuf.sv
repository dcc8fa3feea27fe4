// =============================================================================
// vz_vmu_obuf.sv : vector result buffer and scratchpad write client
// =============================================================================

// Result rows queue in a RAM and reach the write request through a head and
// a skid stage, as in the NTT result buffer. A row of VMU_MULC, or any row
// while a backlog waits, is written whole. Other rows go out as two halves
// of 64 banks, which leaves the other half of the banks to load beats in
// every cycle. Rows of a dropped limb leave the head without a request.
module vz_vmu_obuf
  import vz_pkg::*;
  import vz_vmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // result rows, SumAt; the entry keeps the write fields of the tag
  input logic                push_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input rd_tag_t             push_tag_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input rword_t  [Lanes-1:0] push_data_i,

  // limbs, dead flags now and at the coming edge
  input ctx_t [NumCtx-1:0] ctx_i,
  input logic [NumCtx-1:0] ctx_dead_i,
  input logic [NumCtx-1:0] ctx_dead_next_i,

  // scratchpad write client
  output spad_wr_req_t spad_wr_req_o,
  input  logic         spad_wr_gnt_i,

  // leaving rows and their check
  output logic                pop_o,
  output logic     [CtxW-1:0] pop_ctx_o,
  output ctx_err_t            err_o
);

  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic                full;
    logic [SpadRowW-1:0] row;
    logic [SwapW-1:0]    swap;
    logic [RowW-1:0]     limb_row;
    rword_t [Lanes-1:0]  data;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned PtrW = $clog2(OutDepth);
  localparam int unsigned CountW = $clog2(OutDepth + 1);
  localparam int unsigned Halves = 2;

  // RAM groups of whole 46-bit macros, the register file that the RAM
  // wrapper picks at this depth, so that the split adds no macro
  localparam int unsigned MacroW = 46;
  localparam int unsigned Groups = 8;
  localparam int unsigned GroupW = ((EntryW + MacroW - 1) / MacroW + Groups - 1) / Groups * MacroW;
  localparam int unsigned LastW = EntryW - (Groups - 1) * GroupW;

  if (EntryW <= (Groups - 1) * GroupW || LastW > GroupW) begin : gen_group_check
    $error("vz_vmu_obuf: the entry does not split into the RAM groups");
  end

  // ===========================================================================
  // RAM queue
  // ===========================================================================

  logic                ram_rd;
  logic   [Groups-1:0] group_rd;
  logic   [  PtrW-1:0] wr_ptr_q;
  logic   [  PtrW-1:0] rd_ptr_q;
  logic   [CountW-1:0] count_q;
  logic                inflight_q;
  entry_t              push_entry;
  entry_t              ram_entry;
  logic   [EntryW-1:0] push_bits;
  logic   [EntryW-1:0] ram_bits;

  assign push_entry = '{
          ctx: push_tag_i.ctx,
          full: push_tag_i.full,
          row: push_tag_i.dest_row,
          swap: push_tag_i.dest_swap,
          limb_row: push_tag_i.row,
          data: push_data_i
      };

  assign push_bits = push_entry;
  assign ram_entry = ram_bits;

  // each group reads with its own enable
  for (genvar g = 0; g < Groups; g++) begin : gen_group
    localparam int unsigned Width = (g == Groups - 1) ? LastW : GroupW;

    vz_ram_1r1w #(
      .Depth(OutDepth),
      .Width(Width)
    ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (push_valid_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(push_bits[g*GroupW+:Width]),
      .rd_en_i  (group_rd[g]),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ram_bits[g*GroupW+:Width])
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

  logic                  skid_valid_q;
  entry_t                skid_q;
  logic                  head_valid_q;
  logic                  head_full_q;
  logic                  head_part_q;
  logic                  head_drop;
  logic                  last_part;
  logic                  pop;
  logic                  head_free;
  logic                  head_load;
  logic                  head_full_load;
  logic                  head_valid_next;
  logic                  head_part_next;
  entry_t                head_next;
  logic                  skid_load;
  logic                  skid_keep;
  logic                  skid_valid_next;

  logic   [    CtxW-1:0] head_ctx_q;
  logic   [SpadRowW-1:0] head_row_q;
  logic   [   SwapW-1:0] head_swap_q;
  logic   [    RowW-1:0] head_limb_row_q;
  rword_t [NumBanks-1:0] head_bank_q;

  assign head_drop = ctx_dead_i[head_ctx_q];
  assign last_part = head_full_q || head_part_q;
  assign pop = head_valid_q && (head_drop || (spad_wr_gnt_i && last_part));
  assign head_free = !head_valid_q || pop;
  assign head_load = head_free && (skid_valid_q || inflight_q);
  assign head_next = skid_valid_q ? skid_q : ram_entry;
  assign head_full_load = head_next.full || (count_q >= CountW'(BacklogRows));
  assign head_valid_next = head_free ? head_load : head_valid_q;
  assign head_part_next = !head_free && (spad_wr_gnt_i || head_part_q);
  assign skid_keep = skid_valid_q && !head_free;
  assign skid_load = inflight_q && (skid_valid_q ? head_free : !head_free);
  assign skid_valid_next = skid_keep || skid_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      head_valid_q <= 1'b0;
      head_part_q  <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_next;
      head_valid_q <= head_valid_next;
      head_part_q  <= head_part_next;
    end
  end

  // ===========================================================================
  // RAM read
  // ===========================================================================

  // Two stages hold at most two rows, counting the one in the RAM output, so
  // a read is started while they hold at most one row after this cycle's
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

  // the next cycle's stages hold these rows and, after a read, the RAM output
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

  // bank b takes word b ^ {swap, 00000} of the row
  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_ctx_q      <= head_next.ctx;
      head_full_q     <= head_full_load;
      head_row_q      <= head_next.row;
      head_swap_q     <= head_next.swap;
      head_limb_row_q <= head_next.limb_row;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        head_bank_q[b] <= head_next.data[swapped(BankW'(b), head_next.swap)];
      end
    end
  end

  // ===========================================================================
  // Write request
  // ===========================================================================

  // The valid and the enables of both halves are registered from the next
  // head, so that they reach the scratchpad arbiter straight from flops. A
  // half row holds words 64h to 64h+63, which sit in banks 64(h ^ swap[1]) up.
  logic                req_valid_q;
  logic [  Halves-1:0] half_en_q;
  logic                head_full_next;
  logic                half_bank_next;
  logic [    CtxW-1:0] head_ctx_next;
  logic [  Halves-1:0] half_en_next;
  logic [NumBanks-1:0] bank_en;

  assign head_full_next = head_load ? head_full_load : head_full_q;
  assign half_bank_next = head_part_next ^ (head_load ? head_next.swap[SwapW-1] :
                                                        head_swap_q[SwapW-1]);
  assign head_ctx_next = head_load ? head_next.ctx : head_ctx_q;

  for (genvar h = 0; h < Halves; h++) begin : gen_half_en
    assign half_en_next[h] = head_full_next || (1'(h) == half_bank_next);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= head_valid_next && !ctx_dead_next_i[head_ctx_next];
    end
  end

  always_ff @(posedge clk_i) begin
    half_en_q <= half_en_next;
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank_en
    assign bank_en[b] = half_en_q[b>>HalfBit];
  end

  always_comb begin
    spad_wr_req_o.valid = req_valid_q;
    spad_wr_req_o.en    = bank_en;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      spad_wr_req_o.row[b]  = head_row_q;
      spad_wr_req_o.data[b] = head_bank_q[b].value;
    end
  end

  assign pop_o     = pop;
  assign pop_ctx_o = head_ctx_q;

  // ===========================================================================
  // Write check
  // ===========================================================================

  logic [   WordW-1:0] head_modulus;
  logic [NumBanks-1:0] bank_bad;
  logic [NumBanks-1:0] bad_q;
  logic                chk_valid_q;
  logic [    CtxW-1:0] chk_ctx_q;
  logic [    RowW-1:0] chk_row_q;

  assign head_modulus = ctx_i[head_ctx_q].modulus.q;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_check
    assign bank_bad[bank] = bank_en[bank] && ((vz_res127(
        head_bank_q[bank].value
    ) != head_bank_q[bank].res) || (head_bank_q[bank].value >= head_modulus));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q <= 1'b0;
      err_o       <= '0;
    end else begin
      chk_valid_q  <= spad_wr_req_o.valid && spad_wr_gnt_i;
      err_o.valid  <= chk_valid_q && (|bad_q);
      err_o.ctx    <= chk_ctx_q;
      err_o.cause  <= CauseResidue;
      err_o.detail <= {8'(SrcWrite), 47'b0, chk_row_q};
    end
  end

  always_ff @(posedge clk_i) begin
    bad_q     <= bank_bad;
    chk_ctx_q <= head_ctx_q;
    chk_row_q <= head_limb_row_q;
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

  a_row_or_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_wr_req_o.valid |-> ($countones(
      spad_wr_req_o.en
  ) == (head_full_q ? NumBanks : NumBanks / 2)));

  a_valid_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_q == (head_valid_q && !ctx_dead_i[head_ctx_q]));

  for (genvar b = 0; b < NumBanks; b++) begin : gen_en_check
    a_en_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_en[b] == (head_full_q || (1'(b >> HalfBit) == (head_part_q ^ head_swap_q[SwapW-1]))));
  end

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
      head_row_q
  ) && $stable(
      head_part_q
  ));

  a_full_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_full_q && head_valid_q |-> !head_part_q);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
