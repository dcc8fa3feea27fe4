// =============================================================================
// vz_load_lookup.sv : modulus lookups of the load engine contexts
// =============================================================================

module vz_load_lookup
  import vz_pkg::*;
  import vz_load_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // LOAD contexts
  input  logic [NumCtx-1:0]                  open_req_i,
  input  logic [NumCtx-1:0][ModIdxW-1:0]     open_mod_i,
  input  logic [NumCtx-1:0][LimbW-1:0]       open_limb_i,
  output logic [NumCtx-1:0]                  open_gnt_o,
  output logic [NumCtx-1:0]                  open_done_o,

  // key and constant contexts
  input  logic                               key_open_req_i,
  input  logic [ModIdxW-1:0]                 key_open_mod_i,
  input  logic [LimbW-1:0]                   key_open_limb_i,
  output logic                               key_open_gnt_o,
  output logic                               key_open_done_o,
  input  logic                               const_open_req_i,
  input  logic [ModIdxW-1:0]                 const_open_mod_i,
  output logic                               const_open_gnt_o,
  output logic                               const_open_done_o,

  // modulus table
  output mod_rd_req_t                        mod_rd_req_o,
  // the entry goes to the contexts and the limb table directly
  /* verilator lint_off UNUSEDSIGNAL */
  input  mod_rd_rsp_t                        mod_rd_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // answer to a LOAD context and lookup errors
  output logic                               answer_ctx_o,
  output logic [CtxW-1:0]                    answer_index_o,
  output logic [LimbW-1:0]                   answer_limb_o,
  output logic [ModIdxW-1:0]                 answer_mod_o,
  input  logic [NumErrCtx-1:0][AttemptW-1:0] attempt_i,
  output load_err_t                          err_o
);

  // One lookup per cycle, the answer arrives two cycles after the choice.
  // The key and constant contexts look up once per key limb or block, so
  // they go first and the LOAD contexts rotate behind them.
  typedef struct packed {
    logic               valid;
    logic [StreamW-1:0] ctx;
    logic [LimbW-1:0]   limb;
    logic [ModIdxW-1:0] mod_index;
  } lookup_t;

  logic [CtxW-1:0] open_rr_q;
  logic            open_any;
  logic [CtxW-1:0] open_pick;
  logic            side_open;
  lookup_t         lookup_q;
  lookup_t         answer_q;

  // ===========================================================================
  // Choice
  // ===========================================================================

  always_comb begin
    logic [CtxW-1:0] idx;
    open_any  = 1'b0;
    open_pick = '0;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      idx = open_rr_q + CtxW'(i);
      if (!open_any && open_req_i[idx]) begin
        open_any  = 1'b1;
        open_pick = idx;
      end
    end
  end

  assign side_open         = key_open_req_i || const_open_req_i;
  assign key_open_gnt_o    = key_open_req_i;
  assign const_open_gnt_o  = const_open_req_i && !key_open_req_i;
  assign answer_ctx_o      = answer_q.valid && (answer_q.ctx < StreamW'(NumCtx));
  assign key_open_done_o   = answer_q.valid && (answer_q.ctx == StreamW'(KeyStream));
  assign const_open_done_o = answer_q.valid && (answer_q.ctx == StreamW'(ConstStream));

  always_comb begin
    open_gnt_o  = '0;
    open_done_o = '0;
    if (open_any && !side_open) begin
      open_gnt_o[open_pick] = 1'b1;
    end
    if (answer_ctx_o) begin
      open_done_o[answer_q.ctx[CtxW-1:0]] = 1'b1;
    end
  end

  // ===========================================================================
  // Lookup and answer
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_rr_q <= '0;
      lookup_q  <= '0;
      answer_q  <= '0;
    end else begin
      if (open_any && !side_open) begin
        open_rr_q <= open_pick + 1'b1;
      end
      lookup_q.valid <= open_any || side_open;
      if (key_open_req_i) begin
        lookup_q.ctx       <= StreamW'(KeyStream);
        lookup_q.limb      <= key_open_limb_i;
        lookup_q.mod_index <= key_open_mod_i;
      end else if (const_open_req_i) begin
        lookup_q.ctx       <= StreamW'(ConstStream);
        lookup_q.limb      <= '0;
        lookup_q.mod_index <= const_open_mod_i;
      end else begin
        lookup_q.ctx       <= StreamW'(open_pick);
        lookup_q.limb      <= open_limb_i[open_pick];
        lookup_q.mod_index <= open_mod_i[open_pick];
      end
      answer_q <= lookup_q;
    end
  end

  assign mod_rd_req_o.valid = lookup_q.valid;
  assign mod_rd_req_o.index = lookup_q.mod_index;

  assign answer_index_o  = answer_q.ctx[CtxW-1:0];
  assign answer_limb_o   = answer_q.limb;
  assign answer_mod_o    = answer_q.mod_index;

  always_comb begin
    err_o         = '0;
    err_o.valid   = answer_q.valid && mod_rd_rsp_i.ded;
    err_o.stream  = StreamW'(answer_q.ctx);
    err_o.attempt = attempt_i[answer_q.ctx];
    err_o.cause   = CauseModDed;
    err_o.limb    = answer_q.limb;
    err_o.detail  = 64'(answer_q.mod_index);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_mod_answer: assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer_q.valid |-> mod_rd_rsp_i.valid);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
