// =============================================================================
// vz_ntt_twiddle.sv : per-limb root tables and twiddle base generator
// =============================================================================

// The twiddle of stage s, group r is root[s] * P0[r[4:0]] * P1[r[9:5]] *
// P2[r[14:10]]. For beat c the first column's group is (16c + lane) mod 2^s
// and the second column's (32c + lane) mod 2^s, so each splits into a base
// from the fields of 16c or 32c and a lane factor P0[lane mod 2^s]. The bases
// are built here ahead of the reads as a two-level product, one beat per
// cycle, and queued; the columns multiply them by their lane factors.
module vz_ntt_twiddle
  import vz_pkg::*;
  import vz_ntt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // limbs
  input ctx_t [NumCtx-1:0] ctx_i,
  input logic [NumCtx-1:0] ctx_ready_i,
  input logic [NumCtx-1:0] ctx_dead_i,

  // table loads
  input logic                  tab_wr_valid_i,
  input logic   [    CtxW-1:0] tab_wr_bank_i,
  input logic   [TabAddrW-1:0] tab_wr_addr_i,
  input rword_t                tab_wr_data_i,

  // restart after the issuer abandoned a limb
  input logic              restart_i,
  input logic [  CtxW-1:0] restart_ptr_i,
  input logic [NumCtx-1:0] restart_pend_i,

  // bases, one entry per read beat
  output logic  head_valid_o,
  output base_t head_o,
  input  logic  pop_i,

  // lane factors for the two columns
  input  logic   [  CtxW-1:0] lf1_bank_i,
  input  logic   [StageW-1:0] lf1_stage_i,
  input  logic                lf1_type_y_i,
  output rword_t [ Bflys-1:0] lf1_o,
  input  logic   [  CtxW-1:0] lf2_bank_i,
  input  logic   [StageW-1:0] lf2_stage_i,
  input  logic                lf2_type_y_i,
  output rword_t [ Bflys-1:0] lf2_o
);

  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    logic [PassW-1:0] pass;
    logic [BeatW-1:0] beat;
    modulus_t         modulus;
  } lvl1_tag_t;

  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    logic [PassW-1:0] pass;
    logic [BeatW-1:0] beat;
    logic             err;
  } lvl2_tag_t;

  // ===========================================================================
  // Tables
  // ===========================================================================

  // a register file: the lane factors read 64 words at once
  rword_t [NumCtx-1:0][TabWords-1:0] tab_q;

  always_ff @(posedge clk_i) begin
    if (tab_wr_valid_i) begin
      tab_q[tab_wr_bank_i][tab_wr_addr_i] <= tab_wr_data_i;
    end
  end

  function automatic logic [FieldW-1:0] field_mask(input logic [StageW-1:0] stage);
    return (stage >= StageW'(FieldW)) ? '1 : FieldW'((1 << stage) - 1);
  endfunction

  // lane factors
  for (genvar f = 0; f < Bflys; f++) begin : gen_lane
    localparam logic [FieldW-1:0] IdxX = FieldW'(f / 2);
    localparam logic [FieldW-1:0] IdxY = FieldW'(f);

    logic [FieldW-1:0] idx1;
    logic [FieldW-1:0] idx2;

    assign idx1     = (lf1_type_y_i ? IdxY : IdxX) & field_mask(lf1_stage_i);
    assign idx2     = (lf2_type_y_i ? IdxY : IdxX) & field_mask(lf2_stage_i);
    assign lf1_o[f] = tab_q[lf1_bank_i][TabP0+32'(idx1)];
    assign lf2_o[f] = tab_q[lf2_bank_i][TabP0+32'(idx2)];
  end

  // ===========================================================================
  // Beat walk
  // ===========================================================================

  logic [    CtxW-1:0] ptr_q;
  logic [   PassW-1:0] pass_q;
  logic [   BeatW-1:0] beat_q;
  logic [  NumCtx-1:0] pend_q;
  logic [BaseCntW-1:0] count_q;
  logic [ BaseLat-1:0] live_q;

  // the walk needs the transform size, direction and modulus of the limb
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     PassW:0] passes;
  logic [   BeatW-1:0] last_beat;
  logic                end_pass;
  logic                end_limb;
  logic                launch;
  logic                skip;

  assign cur = ctx_i[ptr_q];
  assign passes = num_passes(cur.log_n);
  assign last_beat = BeatW'((1 << (cur.log_n - LogNW'(6))) - 1);
  assign end_pass = (beat_q == last_beat);
  assign end_limb = end_pass && ({1'b0, pass_q} == passes - 1'b1);
  assign launch    = pend_q[ptr_q] && !ctx_dead_i[ptr_q] && (count_q < BaseCntW'(BaseDepth)) &&
                     !restart_i;
  assign skip = pend_q[ptr_q] && ctx_dead_i[ptr_q] && !restart_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q   <= '0;
      pass_q  <= '0;
      beat_q  <= '0;
      pend_q  <= '0;
      count_q <= '0;
      live_q  <= '0;
    end else if (restart_i) begin
      ptr_q   <= restart_ptr_i;
      pass_q  <= '0;
      beat_q  <= '0;
      pend_q  <= restart_pend_i | ctx_ready_i;
      count_q <= '0;
      live_q  <= '0;
    end else begin
      live_q  <= {live_q[BaseLat-2:0], launch};
      count_q <= count_q + BaseCntW'(launch) - BaseCntW'(pop_i);
      pend_q  <= pend_q | ctx_ready_i;
      if (skip || (launch && end_limb)) begin
        ptr_q         <= ~ptr_q;
        pass_q        <= '0;
        beat_q        <= '0;
        pend_q[ptr_q] <= 1'b0;
      end else if (launch) begin
        beat_q <= end_pass ? '0 : beat_q + 1'b1;
        pass_q <= end_pass ? pass_q + 1'b1 : pass_q;
      end
    end
  end

  // ===========================================================================
  // Table lookups
  // ===========================================================================

  logic [StageW-1:0] stage_x_cur;
  logic [StageW-1:0] stage_y_cur;
  logic [GroupW-1:0] group_x;
  logic [GroupW-1:0] group_y;

  assign stage_x_cur = stage_x(cur.log_n, pass_q, cur.inv);
  assign stage_y_cur = stage_y(cur.log_n, pass_q, cur.inv);
  assign group_x     = GroupW'({beat_q, 4'b0}) & GroupW'((1 << stage_x_cur) - 1);
  assign group_y     = GroupW'({beat_q, 5'b0}) & GroupW'((1 << stage_y_cur) - 1);

  rword_t    [3:0] op_x_q;
  rword_t    [3:0] op_y_q;
  lvl1_tag_t       op_tag_q;

  always_ff @(posedge clk_i) begin
    if (launch) begin
      op_x_q[0] <= tab_q[ptr_q][TabRoot+32'(stage_x_cur)];
      op_x_q[1] <= tab_q[ptr_q][TabP0+32'(group_x[FieldW-1:0])];
      op_x_q[2] <= tab_q[ptr_q][TabP1+32'(group_x[FieldW+:FieldW])];
      op_x_q[3] <= tab_q[ptr_q][TabP2+32'(group_x[2*FieldW+:FieldW])];
      op_y_q[0] <= tab_q[ptr_q][TabRoot+32'(stage_y_cur)];
      op_y_q[1] <= tab_q[ptr_q][TabP0+32'(group_y[FieldW-1:0])];
      op_y_q[2] <= tab_q[ptr_q][TabP1+32'(group_y[FieldW+:FieldW])];
      op_y_q[3] <= tab_q[ptr_q][TabP2+32'(group_y[2*FieldW+:FieldW])];
      op_tag_q  <= '{ctx: ptr_q, pass: pass_q, beat: beat_q, modulus: cur.modulus};
    end
  end

  // ===========================================================================
  // Two-level product
  // ===========================================================================

  rword_t    [3:0] lvl1;
  // the products of one level leave together, one valid per pair is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [3:0] lvl1_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [3:0] lvl1_err;
  lvl1_tag_t       lvl1_tag;

  for (genvar m = 0; m < 4; m++) begin : gen_lvl1
    localparam int unsigned Pair = 2 * (m % 2);

    rword_t a_op;
    rword_t b_op;

    assign a_op = (m < 2) ? op_x_q[Pair] : op_y_q[Pair];
    assign b_op = (m < 2) ? op_x_q[Pair+1] : op_y_q[Pair+1];

    // only the first multiplier of the level carries the tag
    if (m == 0) begin : gen_tagged
      vz_modmul #(
        .Stages(MulStages),
        .tag_t (lvl1_tag_t)
      ) u_mul (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (live_q[0]),
        .shoup_i    (1'b0),
        .a_i        (a_op.value),
        .a_res_i    (a_op.res),
        .b_i        (b_op.value),
        .b_res_i    (b_op.res),
        .b_pre_i    ('0),
        .q_i        (op_tag_q.modulus.q),
        .mu_i       (op_tag_q.modulus.mu),
        .k_i        (op_tag_q.modulus.k),
        .tag_i      (op_tag_q),
        .out_valid_o(lvl1_valid[m]),
        .r_o        (lvl1[m].value),
        .r_res_o    (lvl1[m].res),
        .err_o      (lvl1_err[m]),
        .tag_o      (lvl1_tag)
      );
    end else begin : gen_plain
      vz_modmul #(
        .Stages(MulStages)
      ) u_mul (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (live_q[0]),
        .shoup_i    (1'b0),
        .a_i        (a_op.value),
        .a_res_i    (a_op.res),
        .b_i        (b_op.value),
        .b_res_i    (b_op.res),
        .b_pre_i    ('0),
        .q_i        (op_tag_q.modulus.q),
        .mu_i       (op_tag_q.modulus.mu),
        .k_i        (op_tag_q.modulus.k),
        .tag_i      (1'b0),
        .out_valid_o(lvl1_valid[m]),
        .r_o        (lvl1[m].value),
        .r_res_o    (lvl1[m].res),
        .err_o      (lvl1_err[m]),
        /* verilator lint_off PINCONNECTEMPTY */
        .tag_o      ()
        /* verilator lint_on PINCONNECTEMPTY */
      );
    end
  end

  rword_t    [1:0] lvl2;
  logic      [1:0] lvl2_valid;
  logic      [1:0] lvl2_err;
  lvl2_tag_t       lvl2_tag_in;
  lvl2_tag_t       lvl2_tag;

  assign lvl2_tag_in = '{
          ctx: lvl1_tag.ctx,
          pass: lvl1_tag.pass,
          beat: lvl1_tag.beat,
          err: |lvl1_err
      };

  vz_modmul #(
    .Stages(MulStages),
    .tag_t (lvl2_tag_t)
  ) u_mul_x (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (lvl1_valid[0]),
    .shoup_i    (1'b0),
    .a_i        (lvl1[0].value),
    .a_res_i    (lvl1[0].res),
    .b_i        (lvl1[1].value),
    .b_res_i    (lvl1[1].res),
    .b_pre_i    ('0),
    .q_i        (lvl1_tag.modulus.q),
    .mu_i       (lvl1_tag.modulus.mu),
    .k_i        (lvl1_tag.modulus.k),
    .tag_i      (lvl2_tag_in),
    .out_valid_o(lvl2_valid[0]),
    .r_o        (lvl2[0].value),
    .r_res_o    (lvl2[0].res),
    .err_o      (lvl2_err[0]),
    .tag_o      (lvl2_tag)
  );

  vz_modmul #(
    .Stages(MulStages)
  ) u_mul_y (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (lvl1_valid[2]),
    .shoup_i    (1'b0),
    .a_i        (lvl1[2].value),
    .a_res_i    (lvl1[2].res),
    .b_i        (lvl1[3].value),
    .b_res_i    (lvl1[3].res),
    .b_pre_i    ('0),
    .q_i        (lvl1_tag.modulus.q),
    .mu_i       (lvl1_tag.modulus.mu),
    .k_i        (lvl1_tag.modulus.k),
    .tag_i      (1'b0),
    .out_valid_o(lvl2_valid[1]),
    .r_o        (lvl2[1].value),
    .r_res_o    (lvl2[1].res),
    .err_o      (lvl2_err[1]),
    /* verilator lint_off PINCONNECTEMPTY */
    .tag_o      ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Queue
  // ===========================================================================

  base_t push_data;
  logic  push_ready;

  assign push_data = '{
          ctx: lvl2_tag.ctx,
          pass: lvl2_tag.pass,
          beat: lvl2_tag.beat,
          err: lvl2_tag.err || (|lvl2_err),
          base_x: lvl2[0],
          base_y: lvl2[1]
      };

  vz_fifo #(
    .Depth (BaseDepth),
    .data_t(base_t)
  ) u_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (restart_i),
    .in_valid_i (live_q[BaseLat-1]),
    .in_ready_o (push_ready),
    .in_data_i  (push_data),
    .out_valid_o(head_valid_o),
    .out_ready_i(pop_i),
    .out_data_o (head_o),
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q[BaseLat-1] |-> push_ready);

  a_push_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q[BaseLat-1] |-> (lvl2_valid == '1));

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o && !restart_i);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= BaseCntW'(BaseDepth));

  a_table_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tab_wr_valid_i |-> 32'(tab_wr_addr_i) < TabWords);

  a_ready_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ctx_ready_i & pend_q) == '0);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
