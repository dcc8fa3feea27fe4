// =============================================================================
// vz_ntt_column.sv : 32 butterflies with their twiddle multipliers
// =============================================================================

// Lane 4l+k holds word k of quad l. Butterfly 2l+b takes lanes 4l+b and
// 4l+b+2 and writes lanes 4l+2b and 4l+2b+1, so a column transposes the two
// bits of k and two columns in a row give the radix-4 constant geometry.
module vz_ntt_column
  import vz_pkg::*;
  import vz_ntt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // twiddle launch, TwLead cycles ahead of the data
  input logic                 tw_valid_i,
  input rword_t               tw_base_i,
  input rword_t   [Bflys-1:0] tw_lane_i,
  input modulus_t             tw_mod_i,

  // data
  input logic                 valid_i,
  input bf_op_e               op_i,
  input modulus_t             modulus_i,
  input rword_t   [Lanes-1:0] data_i,

  output logic               valid_o,
  output rword_t [Lanes-1:0] data_o,

  // one cycle after valid_o
  output logic err_o
);

  // ===========================================================================
  // Twiddles: scalar base times lane factor
  // ===========================================================================

  logic                 launch_valid_q;
  rword_t               launch_base_q;
  rword_t   [Bflys-1:0] launch_lane_q;
  // the twiddle multipliers take no residue of q
  /* verilator lint_off UNUSEDSIGNAL */
  modulus_t             launch_mod_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_valid_q <= 1'b0;
    end else begin
      launch_valid_q <= tw_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tw_valid_i) begin
      launch_base_q <= tw_base_i;
      launch_lane_q <= tw_lane_i;
      launch_mod_q  <= tw_mod_i;
    end
  end

  rword_t [Bflys-1:0] twiddle;
  logic   [Bflys-1:0] tw_out_valid;
  logic   [Bflys-1:0] tw_err;

  for (genvar f = 0; f < Bflys; f++) begin : gen_tw
    vz_modmul #(
      .Stages(MulStages)
    ) u_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (launch_valid_q),
      .shoup_i    (1'b0),
      .a_i        (launch_base_q.value),
      .a_res_i    (launch_base_q.res),
      .b_i        (launch_lane_q[f].value),
      .b_res_i    (launch_lane_q[f].res),
      .b_pre_i    ('0),
      .q_i        (launch_mod_q.q),
      .mu_i       (launch_mod_q.mu),
      .k_i        (launch_mod_q.k),
      .tag_i      (1'b0),
      .out_valid_o(tw_out_valid[f]),
      .r_o        (twiddle[f].value),
      .r_res_o    (twiddle[f].res),
      .err_o      (tw_err[f]),
      /* verilator lint_off PINCONNECTEMPTY */
      .tag_o      ()
      /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // twiddle errors travel with the beat to the output check
  localparam int unsigned TwErrDelay = ColLat + 1 - PreStages;

  logic [TwErrDelay-1:0] tw_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_err_q <= '0;
    end else begin
      tw_err_q <= {tw_err_q[TwErrDelay-2:0], |tw_err};
    end
  end

  // ===========================================================================
  // Butterflies
  // ===========================================================================

  // operation and modulus of the beat through the column
  bf_op_e   op_q [1:ColLat-1];
  modulus_t mod_q[1:ColLat-1];

  always_ff @(posedge clk_i) begin
    op_q[1]  <= op_i;
    mod_q[1] <= modulus_i;
    for (int unsigned d = 2; d < ColLat; d++) begin
      op_q[d]  <= op_q[d-1];
      mod_q[d] <= mod_q[d-1];
    end
  end

  logic [Bflys-1:0] bf_valid;
  logic [Bflys-1:0] bf_err;

  for (genvar f = 0; f < Bflys; f++) begin : gen_bfly
    localparam int unsigned Quad = f / 2;
    localparam int unsigned Half = f % 2;
    localparam int unsigned InX = 4 * Quad + Half;
    localparam int unsigned InY = InX + 2;
    localparam int unsigned OutX = 4 * Quad + 2 * Half;
    localparam int unsigned OutY = OutX + 1;

    vz_ntt_bfly u_bfly (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .x_i       (data_i[InX]),
      .y_i       (data_i[InY]),
      .op_pre1_i (op_i),
      .mod_pre1_i(modulus_i),
      .op_pre2_i (op_q[1]),
      .mod_pre2_i(mod_q[1]),
      .op_mul_i  (op_q[PreStages]),
      .mod_mul_i (mod_q[PreStages]),
      .op_post_i (op_q[ColLat-1]),
      .mod_post_i(mod_q[ColLat-1]),
      .tw_i      (twiddle[f]),
      .valid_o   (bf_valid[f]),
      .x_o       (data_o[OutX]),
      .y_o       (data_o[OutY]),
      .err_o     (bf_err[f])
    );
  end

  assign valid_o = bf_valid[0];
  assign err_o   = (|bf_err) || tw_err_q[TwErrDelay-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_twiddle_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> $past(tw_valid_i, TwLead));

  a_twiddle_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tw_valid_i |-> ##TwLead valid_i);

  a_twiddle_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      valid_i, PreStages
  ) |-> (tw_out_valid == '1));

  a_lanes_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bf_valid == '0) || (bf_valid == '1));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
