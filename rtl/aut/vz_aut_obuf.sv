// =============================================================================
// vz_aut_obuf.sv : automorphism result buffer and scratchpad write client
// =============================================================================

// Result rows arrive in bank order and queue in a RAM, reaching the write
// request through two flop slots used in turn. The head is the older slot.
// Rows of a dropped limb leave the head without a request. The residue
// check and the write sum take the head itself.
module vz_aut_obuf
  import vz_pkg::*;
  import vz_aut_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // results
  input logic                           push_valid_i,
  input logic [    CtxW-1:0]            push_ctx_i,
  input logic [SpadRowW-1:0]            push_row_i,
  input logic [   Lanes-1:0][WordW-1:0] push_data_i,
  input logic [   Lanes-1:0][ ResW-1:0] push_res_i,

  // limbs, now and at the coming edge
  input logic [NumCtx-1:0] ctx_dead_i,
  input logic [NumCtx-1:0] ctx_dead_next_i,

  // scratchpad write client
  output spad_wr_req_t spad_wr_req_o,
  input  logic         spad_wr_gnt_i,

  // leaving rows, their write sum and their check
  output logic                            pop_o,
  output logic     [ CtxW-1:0]            pop_ctx_o,
  output logic                            wr_valid_o,
  output logic     [Lanes-1:0][WordW-1:0] wr_data_o,
  output ctx_err_t                        err_o
);

  typedef struct packed {
    logic [CtxW-1:0]             ctx;
    logic [SpadRowW-1:0]         row;
    logic [Lanes-1:0][WordW-1:0] data;
    logic [Lanes-1:0][ResW-1:0]  res;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned PtrW = $clog2(OutDepth);
  localparam int unsigned CountW = $clog2(OutDepth + 1);
  localparam int unsigned Slots = 2;

  // RAM groups of whole 46-bit macros, the register file that the RAM
  // wrapper picks at this depth, so that the split adds no macro
  localparam int unsigned MacroW = 46;
  localparam int unsigned Groups = 8;
  localparam int unsigned GroupW = ((EntryW + MacroW - 1) / MacroW + Groups - 1) / Groups * MacroW;
  localparam int unsigned LastW = EntryW - (Groups - 1) * GroupW;

  if (EntryW <= (Groups - 1) * GroupW || LastW > GroupW) begin : gen_group_check
    $error("vz_aut_obuf: the entry does not split into the RAM groups");
  end

  // ===========================================================================
  // RAM queue
  // ===========================================================================

  logic                          ram_rd_q;
  logic [Groups-1:0]             group_rd_q;
  logic [Groups-1:0][  PtrW-1:0] group_ptr_q;
  logic             [  PtrW-1:0] wr_ptr_q;
  logic             [CountW-1:0] count_q;
  logic                          out_valid_q;
  entry_t                        push_entry;
  entry_t                        ram_entry;
  logic             [EntryW-1:0] push_bits;
  logic             [EntryW-1:0] ram_bits;

  assign push_entry = '{ctx: push_ctx_i, row: push_row_i, data: push_data_i, res: push_res_i};
  assign push_bits  = push_entry;
  assign ram_entry  = ram_bits;

  // each group reads with its own enable and address registers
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
      .rd_en_i  (group_rd_q[g]),
      .rd_addr_i(group_ptr_q[g]),
      .rd_data_o(ram_bits[g*GroupW+:Width])
    );
  end

  // ===========================================================================
  // Slots and head
  // ===========================================================================

  // packed, so that synthesis keeps the slots as registers
  logic   [Slots-1:0] slot_valid_q;
  logic   [Slots-1:0] slot_valid_next;
  entry_t [Slots-1:0] slot_q;
  logic               fill_ptr_q;
  logic               head_ptr_q;
  logic               out_take;
  logic               head_valid;
  entry_t             head;
  logic               head_drop;
  logic               pop;

  // a row moves in only while a slot is free before this cycle's pop
  assign out_take = out_valid_q && !(&slot_valid_q);

  assign head_valid = slot_valid_q[head_ptr_q];
  assign head_drop = ctx_dead_i[head.ctx];
  assign pop = head_valid && (head_drop || spad_wr_gnt_i);

  for (genvar s = 0; s < Slots; s++) begin : gen_slot_next
    assign slot_valid_next[s] = (slot_valid_q[s] && !(pop && (head_ptr_q == 1'(s)))) ||
                                (out_take && (fill_ptr_q == 1'(s)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      fill_ptr_q   <= 1'b0;
      head_ptr_q   <= 1'b0;
    end else begin
      slot_valid_q <= slot_valid_next;
      if (out_take) begin
        fill_ptr_q <= !fill_ptr_q;
      end
      if (pop) begin
        head_ptr_q <= !head_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Slots; s++) begin
      if (out_take && (fill_ptr_q == 1'(s))) begin
        slot_q[s] <= ram_entry;
      end
    end
  end

  // ===========================================================================
  // Head select per bank group
  // ===========================================================================

  // Each bank group selects its words, residues and row with its own copy
  // of the head pointer, so that no register steers more than 639 head bits
  // and no row bit drives more than one group of banks. The copies step
  // from their own values, so that synthesis cannot merge them.
  localparam int unsigned HeadCopies = SpadGroups;
  localparam int unsigned CopyBanks = Lanes / HeadCopies;

  if (Lanes % HeadCopies != 0) begin : gen_copy_check
    $error("vz_aut_obuf: the banks do not split into the head copies");
  end

  logic [HeadCopies-1:0]                head_copy_q;
  logic [HeadCopies-1:0][SpadRowW-1:0]  copy_row;
  logic [     Lanes-1:0][SpadRowW-1:0]  bank_row;
  logic [     Lanes-1:0][   WordW-1:0]  head_data;
  logic [     Lanes-1:0][    ResW-1:0]  head_res;

  for (genvar c = 0; c < HeadCopies; c++) begin : gen_head_copy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_copy_q[c] <= 1'b0;
      end else if (pop) begin
        head_copy_q[c] <= !head_copy_q[c];
      end
    end

    assign copy_row[c] = slot_q[head_copy_q[c]].row;

    for (genvar b = c * CopyBanks; b < (c + 1) * CopyBanks; b++) begin : gen_bank
      assign head_data[b] = slot_q[head_copy_q[c]].data[b];
      assign head_res[b]  = slot_q[head_copy_q[c]].res[b];
      assign bank_row[b]  = copy_row[c];
    end
  end

  // the control fields stay on the pointer itself
  assign head = '{
      ctx: slot_q[head_ptr_q].ctx,
      row: slot_q[head_ptr_q].row,
      data: head_data,
      res: head_res
    };

  // ===========================================================================
  // Read one cycle ahead
  // ===========================================================================

  // The RAM output holds its row until the next read, so it is a third
  // stage. The next cycle's read is decided now and registered once for the
  // count and once per RAM group, so that no gate drives the enables of
  // every macro. It is the read that the next cycle's occupancy asks for,
  // so rows move in the same cycles as with a read formed in its own cycle.
  logic out_held;
  logic slots_full_next;
  logic rd_after_read;
  logic rd_after_idle;

  assign out_held = out_valid_q && !out_take;
  assign slots_full_next = &slot_valid_next;

  // a read now fills the RAM output, so the next read needs a free slot
  assign rd_after_read = (push_valid_i || (count_q > CountW'(1))) && !slots_full_next;
  assign rd_after_idle = (push_valid_i || (count_q != '0)) && (!out_held || !slots_full_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      count_q     <= '0;
      out_valid_q <= 1'b0;
      ram_rd_q    <= 1'b0;
    end else begin
      ram_rd_q    <= ram_rd_q ? rd_after_read : rd_after_idle;
      out_valid_q <= ram_rd_q || out_held;
      count_q     <= count_q + CountW'(push_valid_i) - CountW'(ram_rd_q);
      if (push_valid_i) begin
        wr_ptr_q <= (wr_ptr_q == PtrW'(OutDepth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
    end
  end

  // Every copy steps from its own value, so that synthesis cannot merge the
  // copies back into one register.
  for (genvar g = 0; g < Groups; g++) begin : gen_group_rd
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_rd_q[g]  <= 1'b0;
        group_ptr_q[g] <= '0;
      end else begin
        group_rd_q[g] <= group_rd_q[g] ? rd_after_read : rd_after_idle;
        if (group_rd_q[g]) begin
          group_ptr_q[g] <= (group_ptr_q[g] == PtrW'(OutDepth - 1)) ? '0 : group_ptr_q[g] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Write request
  // ===========================================================================

  // The valid is registered from the next head and the next dead flags, so
  // that it reaches the scratchpad arbiter straight from a flop.
  logic                       req_valid_q;
  logic                       head_ptr_next;
  logic [Slots-1:0][CtxW-1:0] slot_ctx_next;
  logic [ CtxW-1:0]           head_ctx_next;

  assign head_ptr_next = head_ptr_q ^ pop;

  for (genvar s = 0; s < Slots; s++) begin : gen_slot_ctx
    assign slot_ctx_next[s] = (out_take && (fill_ptr_q == 1'(s))) ? ram_entry.ctx : slot_q[s].ctx;
  end

  assign head_ctx_next = slot_ctx_next[head_ptr_next];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= slot_valid_next[head_ptr_next] && !ctx_dead_next_i[head_ctx_next];
    end
  end

  assign spad_wr_req_o = '{valid: req_valid_q, en: '1, row: bank_row, data: head_data};

  assign pop_o = pop;
  assign pop_ctx_o = head.ctx;
  assign wr_valid_o = pop && !head_drop;
  assign wr_data_o = head_data;

  // ===========================================================================
  // Write check
  // ===========================================================================

  logic [Lanes-1:0] bank_bad;

  for (genvar b = 0; b < Lanes; b++) begin : gen_check
    assign bank_bad[b] = (vz_res127(head.data[b]) != head.res[b]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o.valid  <= pop && !head_drop && (|bank_bad);
      err_o.ctx    <= head.ctx;
      err_o.cause  <= CauseResidue;
      err_o.detail <= {8'(SrcWrite), 41'b0, head.row};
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
    push_valid_i |-> (count_q < CountW'(OutDepth)) || ram_rd_q);

  a_read_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_rd_q |-> (count_q != '0));

  // the read decided a cycle ahead is the one the occupancy asks for now
  a_read_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_rd_q == ((count_q != '0) && (!out_valid_q || out_take)));

  a_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (group_rd_q == {Groups{ram_rd_q}}) && (group_ptr_q == {Groups{group_ptr_q[0]}}));

  a_head_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_copy_q == {HeadCopies{head_ptr_q}});

  a_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_take |-> !slot_valid_q[fill_ptr_q]);

  a_head_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !head_valid |-> (slot_valid_q == '0));

  a_valid_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_q == (head_valid && !ctx_dead_i[head.ctx]));

  a_gnt_on_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_wr_gnt_i |-> spad_wr_req_o.valid);

  a_hold_until_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_wr_req_o.valid && !spad_wr_gnt_i |=> head_valid && $stable(
    head
  ));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
